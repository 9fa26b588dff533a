=============================
Kinabalu-DFT Design Review
=============================

1. Method
=========

The plan was reviewed before any RTL by reviewers who read only the
requirements and the plan. They worked concrete cases through it and reported
only faults they could show. A second review of the plan found six further
cases (R-1 to R-6). Each finding below has its failing case, severity, the
fix now in the specification and the test or run that covers it.

2. Findings
===========

The findings are listed in the following table. "Not yet covered" names the
unit whose tests still have to show the case.

=====  ========  ==========================================  ==========================================  ==============================
Id     Severity  Failing case                                Fix                                         Covered by
=====  ========  ==========================================  ==========================================  ==============================
DR-1   Serious   Two opens on different lanes share one      A lane with a constant response over every  See the interconnect engine's
                 response and were reported as a short; a   vector is an open; with one group the       unit tests (README)
                 lone short ORing to all ones looked like    single G vector drives nothing
                 an open
DR-2   Serious   A locked part was open from reset release   Lock resets to locked in both domains and   See the control-path and fuse
                 to the lifecycle read                       clears only after a consistent unlocked     tests (README)
                                                             read
DR-3   Serious   A retired spare came back at the next       Records name each spare by index with its   test-fuse: fuse_program
                 boot; a skipped block's spare was reused    state; later entries override; program
                                                             refused while a CRC error is sticky
DR-4   Serious   TLR flipped the TCK-side toggle and         Toggles and held words reset by functional  See the control-path tests
                 replayed the last REGACC write              or power-on reset only                      (README)
DR-5   Serious   An inline READ overtook the last fetched    An inline send waits until fetch is idle    See the hub tests (README)
                 pattern
DR-6   Serious   A full response FIFO stored cut packets     Store whole packets only, count drops       See the hub tests (README)
DR-7   Serious   Registered hops ran at half rate or lost    Buffers of round trip plus one, ready low   See the router and endpoint
                 flits in flight                             below the round trip                        tests (README)
DR-8   Serious   A 64-beat buffer limited fetch to four      256x128 buffer, space reserved per burst    See the hub tests (README)
                 bursts in flight
DR-9   Serious   Serial final allocation overran the March   Several choices per cycle, verdict within   See the analyser cross-check
                 C- budget                                   40 cycles                                   (README)
DR-10  Serious   The external master sampled TDO too early   Programmable TDO sample point               See the processor tests
                 at /8 with a real board delay                                                           (README)
DR-11  Lesser    A lock raised an interrupt that could not   Lock masks ``o_irq``                        See the control-path tests
                 be cleared                                                                              (README)
DR-12  Lesser    BIST_STATUS done and fail crossed apart     One registered pass bit per controller      See R-4
DR-13  Lesser    ``i_rst_n`` reset the TAP                   TAP reset by TRST or power-on only          See the control-path tests
                                                                                                         (README)
DR-14  Lesser    A READ answer built late could be emptied   Snapshot at the READ's place in the stream  See the endpoint tests
                 by a later log clear                                                                    (README)
DR-15  Lesser    After a read error the processor kept       Fetch refuses descriptors until cleared;    See the hub and processor
                 enqueuing                                   the processor halts                         tests (README)
R-1    Serious   On a locked die a fuse CRC error at boot    A sticky boot repair error forces every     See the control-path tests
                 was invisible: interrupt masked, status     March pass bit to fail in BIST_STATUS and   (README)
                 refused, pass bits unaffected               BIST_PASS
R-2    Serious   A software lock written during boot was     Two bits: fuse lock and software lock, the  See the control-path tests
                 cleared by the unlocked lifecycle read      effective lock is their OR                  (README)
R-3    Serious   Lock set with TCK stopped left the          The TCK copy of the lock is set             See the control-path tests
                 boundary in test mode                       asynchronously and released through the     (README)
                                                             synchronizer; boundary controls gated
R-4    Serious   Done and fail synchronized apart could      One glitch-free registered pass bit per     See the control-path tests
                 show a pass for a failed memory             controller crosses as the verdict           (README)
R-5    Serious   A functional reset relocked an unlocked     Lock state reset by power-on only; a read   See the control-path tests
                 die and dropped EXTEST                      after functional reset can only set it      (README)
R-6    Serious   Masters sharing a window corrupted each     One address register per master in every   See the processor and fuse
                 other's accesses                            window                                      tests (README)
=====  ========  ==========================================  ==========================================  ==============================
