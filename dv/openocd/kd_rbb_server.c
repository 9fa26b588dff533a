/* =============================================================================
 * kd_rbb_server.c : OpenOCD remote_bitbang server polled through DPI-C
 * =============================================================================
 * The testbench calls kd_rbb_open once and kd_rbb_poll every few clock
 * cycles. A poll never blocks: it serves queued commands until one of them
 * changes a pin, so the design sees every pin change for at least one poll
 * interval. Pins are packed as {trst_n, tck, tms, tdi} in bits 3:0.
 */

#include <arpa/inet.h>
#include <errno.h>
#include <fcntl.h>
#include <netinet/in.h>
#include <netinet/tcp.h>
#include <stdio.h>
#include <string.h>
#include <sys/socket.h>
#include <sys/time.h>
#include <time.h>
#include <unistd.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Poll results */
#define RBB_IDLE    0
#define RBB_CHANGED 1
#define RBB_QUIT    2
#define RBB_ERROR   (-1)

#define RBB_ACCEPT_TIMEOUT_S 120

static int           listen_fd = -1;
static int           client_fd = -1;
static unsigned char rx_buf[4096];
static int           rx_len  = 0;
static int           rx_pos  = 0;
static int           pins    = 0x8;  /* trst_n high, tck, tms, tdi low */
static time_t        open_time;
static long          commands = 0;

static int set_nonblocking(int fd) {
  int flags = fcntl(fd, F_GETFL, 0);
  return (flags < 0) ? -1 : fcntl(fd, F_SETFL, flags | O_NONBLOCK);
}

/* Opens a loopback listener; port 0 lets the kernel choose a free port. The
 * chosen port is written to port_file for the script. Returns the port or -1. */
int kd_rbb_open(int port, const char *port_file) {
  struct sockaddr_in addr;
  socklen_t          len = sizeof(addr);
  int                one = 1;
  FILE              *f;
  listen_fd = socket(AF_INET, SOCK_STREAM, 0);
  if (listen_fd < 0) {
    perror("kd_rbb_open: socket");
    return -1;
  }
  setsockopt(listen_fd, SOL_SOCKET, SO_REUSEADDR, &one, sizeof(one));
  memset(&addr, 0, sizeof(addr));
  addr.sin_family      = AF_INET;
  addr.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
  addr.sin_port        = htons((unsigned short)port);
  if (bind(listen_fd, (struct sockaddr *)&addr, sizeof(addr)) < 0 ||
      listen(listen_fd, 1) < 0 || set_nonblocking(listen_fd) < 0 ||
      getsockname(listen_fd, (struct sockaddr *)&addr, &len) < 0) {
    perror("kd_rbb_open: bind/listen");
    close(listen_fd);
    listen_fd = -1;
    return -1;
  }
  port = ntohs(addr.sin_port);
  if (port_file && port_file[0]) {
    char tmp[1024];
    snprintf(tmp, sizeof(tmp), "%s.tmp", port_file);
    f = fopen(tmp, "w");
    if (!f) {
      perror("kd_rbb_open: port file");
      return -1;
    }
    fprintf(f, "%d\n", port);
    fclose(f);
    rename(tmp, port_file);  /* the script never reads a half-written file */
  }
  open_time = time(NULL);
  return port;
}

static void send_byte(unsigned char c) {
  for (;;) {
    ssize_t n = send(client_fd, &c, 1, MSG_NOSIGNAL);
    if (n == 1) return;
    if (n < 0 && (errno == EAGAIN || errno == EWOULDBLOCK || errno == EINTR)) continue;
    return;
  }
}

/* Serves queued commands. tdo is the design's TDO now; *out_pins receives the
 * pins after the poll. */
int kd_rbb_poll(int tdo, int *out_pins) {
  int changed = 0;
  *out_pins = pins;
  if (listen_fd < 0) return RBB_ERROR;
  if (client_fd < 0) {
    int fd = accept(listen_fd, NULL, NULL);
    if (fd < 0) {
      if (time(NULL) - open_time > RBB_ACCEPT_TIMEOUT_S) {
        fprintf(stderr, "kd_rbb_poll: no client within %d s\n", RBB_ACCEPT_TIMEOUT_S);
        return RBB_ERROR;
      }
      usleep(1000);  /* nothing to simulate for until the client arrives */
      return RBB_IDLE;
    }
    int one = 1;
    setsockopt(fd, IPPROTO_TCP, TCP_NODELAY, &one, sizeof(one));
    set_nonblocking(fd);
    client_fd = fd;
    fprintf(stderr, "kd_rbb_poll: client connected\n");
  }
  while (!changed) {
    if (rx_pos >= rx_len) {
      ssize_t n = recv(client_fd, rx_buf, sizeof(rx_buf), 0);
      if (n == 0) return RBB_QUIT;  /* client closed */
      if (n < 0) {
        if (errno == EAGAIN || errno == EWOULDBLOCK || errno == EINTR) break;
        perror("kd_rbb_poll: recv");
        return RBB_ERROR;
      }
      rx_len = (int)n;
      rx_pos = 0;
    }
    unsigned char c = rx_buf[rx_pos++];
    commands++;
    switch (c) {
      case 'B': case 'b':
        break;                                   /* blink: no LED */
      case 'R':
        send_byte(tdo ? '1' : '0');
        break;
      case '0': case '1': case '2': case '3':
      case '4': case '5': case '6': case '7':
        pins    = (pins & 0x8) | (c - '0');      /* tck tms tdi in bits 2:0 */
        changed = 1;
        break;
      case 'r': case 's':                        /* trst released */
        pins    = pins | 0x8;
        changed = 1;
        break;
      case 't': case 'u':                        /* trst asserted */
        pins    = pins & 0x7;
        changed = 1;
        break;
      case 'Q':
        *out_pins = pins;
        return RBB_QUIT;
      default:
        break;                                   /* sleeps, newlines: nothing */
    }
  }
  *out_pins = pins;
  return changed ? RBB_CHANGED : RBB_IDLE;
}

void kd_rbb_close(void) {
  if (client_fd >= 0) close(client_fd);
  if (listen_fd >= 0) close(listen_fd);
  client_fd = -1;
  listen_fd = -1;
  fprintf(stderr, "kd_rbb_close: %ld commands served\n", commands);
}

#ifdef __cplusplus
}
#endif
