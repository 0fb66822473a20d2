"""Job slots shared with the job server of a parallel make."""

import os
import re
import select
import stat
import threading


class JobSlots:
    """Slots for parallel runs, taken from the job server of a parallel make when there is one."""

    def __init__(self, jobs):
        self.limit = threading.Semaphore(jobs)
        self.lock = threading.Lock()
        self.own_free = True
        self.read_fd = None
        self.write_fd = None
        match = re.search(r"--jobserver-auth=(\S+)", os.environ.get("MAKEFLAGS", ""))
        if not match:
            return
        auth = match.group(1)
        try:
            if auth.startswith("fifo:"):
                self.read_fd = self.write_fd = os.open(auth[5:], os.O_RDWR)
            else:
                read_fd, write_fd = (int(fd) for fd in auth.split(","))
                if not (stat.S_ISFIFO(os.fstat(read_fd).st_mode) and stat.S_ISFIFO(os.fstat(write_fd).st_mode)):
                    return
                self.read_fd, self.write_fd = read_fd, write_fd
        except (OSError, ValueError):
            # An older make passes its pipe only to recipes that it knows to run make, so keep to --jobs
            # then
            self.read_fd = self.write_fd = None

    def take(self):
        """Wait for a slot. The first is the one make started this runner with."""
        self.limit.acquire()
        if self.read_fd is None:
            return b""
        with self.lock:
            if self.own_free:
                self.own_free = False
                return None
        while True:
            try:
                return os.read(self.read_fd, 1)
            except BlockingIOError:
                select.select([self.read_fd], [], [])

    def give(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        elif token:
            os.write(self.write_fd, token)
        self.limit.release()
