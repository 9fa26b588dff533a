#!/bin/sh
# =============================================================================
# run_openocd.sh : simulation plus OpenOCD session, one PASS or FAIL line
# =============================================================================
# Usage: run_openocd.sh <simulator binary> <work directory>

SIM="$1"
WORK="$2"
HERE=$(dirname "$0")
TARGET=2
VALUE=0x00002A5B

fail() {
  echo "FAIL openocd: $1"
  [ -n "$SIM_PID" ] && kill "$SIM_PID" 2>/dev/null
  exit 1
}

command -v openocd > /dev/null 2>&1 || fail "openocd is not installed"
[ -x "$SIM" ] || fail "simulator $SIM missing"
mkdir -p "$WORK" || fail "cannot create $WORK"
rm -f "$WORK/port" "$WORK/sim.log" "$WORK/openocd.log"

"$SIM" +port_file="$WORK/port" +target=$TARGET +value=${VALUE#0x} +verilator+seed+1 \
  +verilator+rand+reset+2 > "$WORK/sim.log" 2>&1 &
SIM_PID=$!

# The simulator writes its port once the four quadrants have booted
i=0
while [ ! -s "$WORK/port" ]; do
  kill -0 "$SIM_PID" 2>/dev/null || { tail -5 "$WORK/sim.log"; SIM_PID=; fail "simulator exited before opening the socket"; }
  i=$((i + 1))
  [ $i -gt 600 ] && fail "no socket within 60 s"
  sleep 0.1
done
PORT=$(cat "$WORK/port")

timeout 600 openocd -c "set KD_PORT $PORT; set KD_TARGET $TARGET; set KD_VALUE $VALUE" \
  -f "$HERE/kd_rbb.cfg" > "$WORK/openocd.log" 2>&1
OCD_RC=$?
wait "$SIM_PID"
SIM_PID=

grep -E "KD_|tap/device found|Error|UNEXPECTED" "$WORK/openocd.log"
grep -E "^(PASS|FAIL|ERROR|INFO)" "$WORK/sim.log"

grep -q "^KD_OPENOCD PASS" "$WORK/openocd.log" || fail "OpenOCD checks (exit $OCD_RC), see $WORK/openocd.log"
grep -q "^PASS openocd-tb" "$WORK/sim.log" || fail "testbench APB checks, see $WORK/sim.log"
echo "PASS openocd port=$PORT target=$TARGET value=$VALUE"
