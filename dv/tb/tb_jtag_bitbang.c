#include <errno.h>
#include <fcntl.h>
#include <netinet/in.h>
#include <netinet/tcp.h>
#include <poll.h>
#include <signal.h>
#include <spawn.h>
#include <stdio.h>
#include <string.h>
#include <sys/socket.h>
#include <sys/types.h>
#include <sys/wait.h>
#include <time.h>
#include <unistd.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

extern char **environ;

/* SERVER STATE */
static int listen_fd = -1;
static int conn_fd = -1;
static pid_t tool_pid = -1;
static int tool_status = -1;
static unsigned char rx_buf[4096];
static int rx_len;
static int rx_pos;
static char error_text[512];

static void set_error(const char *what) {
  snprintf(error_text, sizeof error_text, "%s: %s", what, errno ? strerror(errno) : "no detail");
}

static long now_ms(void) {
  struct timespec ts;
  clock_gettime(CLOCK_MONOTONIC, &ts);
  return (long)ts.tv_sec * 1000 + ts.tv_nsec / 1000000;
}

/* Reaps the tool if it has exited and returns 1 then. */
static int tool_exited(void) {
  int status;
  if (tool_pid <= 0) return 1;
  if (waitpid(tool_pid, &status, WNOHANG) == tool_pid) {
    tool_status = WIFEXITED(status) ? WEXITSTATUS(status) : 128 + WTERMSIG(status);
    tool_pid = -1;
    return 1;
  }
  return 0;
}

const char *tb_bitbang_error(void) { return error_text; }

/* LISTEN */
/* Port 0 lets the kernel pick a free port, so tests running side by side never collide. */
int tb_bitbang_listen(void) {
  struct sockaddr_in addr;
  socklen_t len = sizeof addr;
  int one = 1;

  error_text[0] = 0;
  listen_fd = socket(AF_INET, SOCK_STREAM, 0);
  if (listen_fd < 0) {
    set_error("socket");
    return -1;
  }
  setsockopt(listen_fd, SOL_SOCKET, SO_REUSEADDR, &one, sizeof one);
  memset(&addr, 0, sizeof addr);
  addr.sin_family = AF_INET;
  addr.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
  addr.sin_port = 0;
  if (bind(listen_fd, (struct sockaddr *)&addr, sizeof addr) < 0 || listen(listen_fd, 1) < 0 ||
      getsockname(listen_fd, (struct sockaddr *)&addr, &len) < 0) {
    set_error("bind 127.0.0.1");
    return -1;
  }
  return ntohs(addr.sin_port);
}

/* START THE TOOL */
/* argv: tool -c command -f script, with stdout and stderr in the log file. */
int tb_bitbang_spawn(const char *tool, const char *command, const char *script, const char *log) {
  posix_spawn_file_actions_t actions;
  char *argv[6];
  int rc;

  tool_status = -1;
  posix_spawn_file_actions_init(&actions);
  posix_spawn_file_actions_addopen(&actions, 0, "/dev/null", O_RDONLY, 0);
  posix_spawn_file_actions_addopen(&actions, 1, log, O_WRONLY | O_CREAT | O_TRUNC, 0644);
  posix_spawn_file_actions_adddup2(&actions, 1, 2);
  argv[0] = (char *)tool;
  argv[1] = (char *)"-c";
  argv[2] = (char *)command;
  argv[3] = (char *)"-f";
  argv[4] = (char *)script;
  argv[5] = NULL;
  rc = posix_spawnp(&tool_pid, tool, &actions, NULL, argv, environ);
  posix_spawn_file_actions_destroy(&actions);
  if (rc != 0) {
    errno = rc;
    set_error(tool);
    tool_pid = -1;
    return -1;
  }
  return 0;
}

/* Waits for the tool to connect, giving up early if it has already exited. */
int tb_bitbang_accept(int timeout_ms) {
  long deadline = now_ms() + timeout_ms;
  struct pollfd pfd;
  int one = 1;

  pfd.fd = listen_fd;
  pfd.events = POLLIN;
  while (now_ms() < deadline) {
    int ready = poll(&pfd, 1, 100);
    if (ready > 0) {
      conn_fd = accept(listen_fd, NULL, NULL);
      if (conn_fd < 0) {
        set_error("accept");
        return -1;
      }
      setsockopt(conn_fd, IPPROTO_TCP, TCP_NODELAY, &one, sizeof one);
      rx_len = 0;
      rx_pos = 0;
      return 0;
    }
    if (ready < 0 && errno != EINTR) {
      set_error("poll");
      return -1;
    }
    if (tool_exited()) {
      snprintf(error_text, sizeof error_text, "tool exited with status %d before it connected", tool_status);
      return -1;
    }
  }
  snprintf(error_text, sizeof error_text, "no connection within %d ms", timeout_ms);
  return -1;
}

/* COMMAND STREAM */
/* Next command byte, -1 on timeout or error, -2 when the tool closed the connection. */
int tb_bitbang_get(int timeout_ms) {
  struct pollfd pfd;
  long deadline;
  ssize_t got;

  if (rx_pos < rx_len) return rx_buf[rx_pos++];
  if (conn_fd < 0) return -2;
  deadline = now_ms() + timeout_ms;
  pfd.fd = conn_fd;
  pfd.events = POLLIN;
  for (;;) {
    long left = deadline - now_ms();
    int ready;
    if (left <= 0) {
      snprintf(error_text, sizeof error_text, "no command within %d ms", timeout_ms);
      return -1;
    }
    ready = poll(&pfd, 1, left > 100 ? 100 : (int)left);
    if (ready < 0 && errno != EINTR) {
      set_error("poll");
      return -1;
    }
    if (ready > 0) break;
  }
  got = recv(conn_fd, rx_buf, sizeof rx_buf, 0);
  if (got == 0) return -2;
  if (got < 0) {
    set_error("recv");
    return -1;
  }
  rx_len = (int)got;
  rx_pos = 1;
  return rx_buf[0];
}

int tb_bitbang_put(int value) {
  unsigned char byte = (unsigned char)value;
  if (conn_fd < 0 || send(conn_fd, &byte, 1, MSG_NOSIGNAL) != 1) {
    set_error("send");
    return -1;
  }
  return 0;
}

/* SHUTDOWN */
/* Exit status of the tool, or -1 if it had to be killed after the timeout. */
int tb_bitbang_finish(int timeout_ms) {
  long deadline = now_ms() + timeout_ms;
  int status = -1;

  if (conn_fd >= 0) close(conn_fd);
  if (listen_fd >= 0) close(listen_fd);
  conn_fd = -1;
  listen_fd = -1;
  if (tool_pid <= 0) return tool_status;
  while (now_ms() < deadline) {
    if (tool_exited()) return tool_status;
    usleep(20000);
  }
  kill(tool_pid, SIGKILL);
  waitpid(tool_pid, &status, 0);
  tool_pid = -1;
  snprintf(error_text, sizeof error_text, "tool still running %d ms after the connection closed", timeout_ms);
  return -1;
}

int tb_bitbang_remove(const char *path) { return unlink(path); }

#ifdef __cplusplus
}
#endif
