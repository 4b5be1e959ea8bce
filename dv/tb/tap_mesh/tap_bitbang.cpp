// OpenOCD remote_bitbang server for the TAP chain testbench, loopback only

#include <arpa/inet.h>
#include <errno.h>
#include <netinet/in.h>
#include <netinet/tcp.h>
#include <poll.h>
#include <signal.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/socket.h>
#include <sys/time.h>
#include <sys/types.h>
#include <sys/wait.h>
#include <unistd.h>

extern "C" {

static int listen_fd = -1;
static int client_fd = -1;

// Listens on 127.0.0.1. Port 0 takes a free port. Returns the port, or -1.
int bitbang_listen(int port) {
  struct sockaddr_in address;
  socklen_t length = sizeof(address);
  int yes = 1;

  signal(SIGPIPE, SIG_IGN);
  listen_fd = socket(AF_INET, SOCK_STREAM, 0);
  if (listen_fd < 0) return -1;
  setsockopt(listen_fd, SOL_SOCKET, SO_REUSEADDR, &yes, sizeof(yes));
  memset(&address, 0, sizeof(address));
  address.sin_family = AF_INET;
  address.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
  address.sin_port = htons((unsigned short)port);
  if (bind(listen_fd, reinterpret_cast<struct sockaddr *>(&address), sizeof(address)) < 0 ||
      listen(listen_fd, 1) < 0 ||
      getsockname(listen_fd, reinterpret_cast<struct sockaddr *>(&address), &length) < 0) {
    perror("bitbang: listen");
    close(listen_fd);
    listen_fd = -1;
    return -1;
  }
  return ntohs(address.sin_port);
}

// Starts a shell command with LNY_BITBANG_PORT set. Returns its pid, or -1.
int bitbang_spawn(const char *command, int port) {
  pid_t pid;
  char value[16];

  fflush(stdout);
  pid = fork();
  if (pid < 0) return -1;
  if (pid == 0) {
    snprintf(value, sizeof(value), "%d", port);
    setenv("LNY_BITBANG_PORT", value, 1);
    close(listen_fd);
    dup2(STDOUT_FILENO, STDERR_FILENO);
    execl("/bin/sh", "sh", "-c", command, (char *)NULL);
    _exit(127);
  }
  return (int)pid;
}

// Waits up to wait_ms of wall-clock time for one client. Returns 1 if one
// connected. The listening socket is closed either way.
int bitbang_accept(int wait_ms) {
  struct pollfd entry = {listen_fd, POLLIN, 0};
  int yes = 1;

  if (listen_fd < 0) return 0;
  if (poll(&entry, 1, wait_ms) == 1) {
    client_fd = accept(listen_fd, NULL, NULL);
    if (client_fd >= 0) setsockopt(client_fd, IPPROTO_TCP, TCP_NODELAY, &yes, sizeof(yes));
  }
  close(listen_fd);
  listen_fd = -1;
  return client_fd >= 0;
}

// Next command byte, or -1 when the client has gone or stayed silent for
// wait_ms of wall-clock time.
int bitbang_receive(int wait_ms) {
  struct pollfd entry = {client_fd, POLLIN, 0};
  unsigned char value;
  ssize_t count;

  if (client_fd < 0) return -1;
  if (poll(&entry, 1, wait_ms) != 1) return -1;
  do {
    count = read(client_fd, &value, 1);
  } while (count < 0 && errno == EINTR);
  return count == 1 ? value : -1;
}

void bitbang_send(int value) {
  unsigned char byte = (unsigned char)value;
  if (client_fd >= 0 && write(client_fd, &byte, 1) != 1) {
    close(client_fd);
    client_fd = -1;
  }
}

void bitbang_close(void) {
  if (client_fd >= 0) close(client_fd);
  if (listen_fd >= 0) close(listen_fd);
  client_fd = -1;
  listen_fd = -1;
}

// Waits up to wait_ms for the spawned command and returns its exit status.
// A command still running is killed and reported as -1.
int bitbang_reap(int pid, int wait_ms) {
  int status;
  for (int waited = 0; waited <= wait_ms; waited += 10) {
    pid_t done = waitpid((pid_t)pid, &status, WNOHANG);
    if (done == (pid_t)pid) return WIFEXITED(status) ? WEXITSTATUS(status) : -1;
    if (done < 0) return -1;
    usleep(10000);
  }
  kill((pid_t)pid, SIGKILL);
  waitpid((pid_t)pid, &status, 0);
  return -1;
}

// Wall-clock milliseconds, for the cycle rate
long long bitbang_wall_ms(void) {
  struct timeval now;
  gettimeofday(&now, NULL);
  return (long long)now.tv_sec * 1000 + now.tv_usec / 1000;
}

}  // extern "C"
