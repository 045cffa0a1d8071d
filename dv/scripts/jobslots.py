"""CPU slots shared by a step's builds and runs, one jobserver token each."""
import heapq
import itertools
import os
import shlex
import threading

POLL_SECONDS = 0.05


def inherited_fifo(makeflags):
    """The jobserver fifo named in make's flags, or None."""
    for flag in shlex.split(makeflags):
        if flag.startswith("--jobserver-auth=fifo:"):
            return flag[len("--jobserver-auth=fifo:") :]
    return None


class Slots:
    """Every verilation, compile and run holds one slot, and make takes more for its parallel jobs.

    Under a calling make's jobserver the slots are its tokens, and the slot that make gave this
    process is lent out first. Otherwise a fifo of the given count is made at private_path, so
    that make's compile jobs can share it. Waiting work is served in order of priority, lowest
    first."""

    def __init__(self, count, private_path):
        inherited = inherited_fifo(os.environ.get("MAKEFLAGS", ""))
        self.private = None
        if inherited and os.path.exists(inherited):
            self.path = inherited
            self.own = [None]
        else:
            self.path = str(private_path)
            if os.path.exists(self.path):
                os.unlink(self.path)
            os.mkfifo(self.path)
            self.private = self.path
            self.own = []
        # the fifo is read without blocking, so that a waiter also sees this process's own
        # slot come back; a blocking read would hold it while every token is taken
        self.handle = os.open(self.path, os.O_RDWR | os.O_NONBLOCK)
        if self.private:
            os.write(self.handle, b"+" * max(count, 1))
        self.condition = threading.Condition()
        self.waiting = []
        self.sequence = itertools.count()

    @property
    def makeflags(self):
        return f"-j --jobserver-auth=fifo:{self.path}"

    def take(self):
        if self.own:
            return True, self.own.pop()
        try:
            token = os.read(self.handle, 1)
        except BlockingIOError:
            return False, None
        return bool(token), token

    def acquire(self, priority):
        entry = (priority, next(self.sequence))
        with self.condition:
            heapq.heappush(self.waiting, entry)
            while True:
                if self.waiting[0] == entry:
                    taken, token = self.take()
                    if taken:
                        break
                self.condition.wait(POLL_SECONDS)
            heapq.heappop(self.waiting)
            self.condition.notify_all()
        return token

    def release(self, token):
        with self.condition:
            if token is None:
                self.own.append(None)
            else:
                os.write(self.handle, token)
            self.condition.notify_all()

    def close(self):
        os.close(self.handle)
        if self.private:
            os.unlink(self.private)
