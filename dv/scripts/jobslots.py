"""CPU slots shared by a step's builds and runs, one jobserver token each."""
import heapq
import itertools
import os
import shlex
import threading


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
            self.handle = os.open(inherited, os.O_RDWR)
            self.own = [None]
        else:
            self.path = str(private_path)
            if os.path.exists(self.path):
                os.unlink(self.path)
            os.mkfifo(self.path)
            self.private = self.path
            self.handle = os.open(self.path, os.O_RDWR)
            os.write(self.handle, b"+" * max(count, 1))
            self.own = []
        self.condition = threading.Condition()
        self.waiting = []
        self.sequence = itertools.count()
        self.reading = False

    @property
    def makeflags(self):
        return f"-j --jobserver-auth=fifo:{self.path}"

    def acquire(self, priority):
        entry = (priority, next(self.sequence))
        with self.condition:
            heapq.heappush(self.waiting, entry)
            while self.waiting[0] != entry or self.reading:
                self.condition.wait()
            if self.own:
                self.waiting.remove(entry)
                heapq.heapify(self.waiting)
                self.condition.notify_all()
                return self.own.pop()
            self.reading = True
        try:
            token = os.read(self.handle, 1)
        finally:
            with self.condition:
                self.waiting.remove(entry)
                heapq.heapify(self.waiting)
                self.reading = False
                self.condition.notify_all()
        return token

    def release(self, token):
        if token is None:
            with self.condition:
                self.own.append(None)
                self.condition.notify_all()
        else:
            os.write(self.handle, token)

    def close(self):
        os.close(self.handle)
        if self.private:
            os.unlink(self.private)
