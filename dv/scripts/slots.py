"""Job slots shared with make's job server, so that every runner of one make -j call together
keeps to its slot count. Outside a job server a runner counts its own --jobs slots."""
import os
import re
import select
import threading


class Slots:
    def __init__(self, jobs):
        self.jobs = max(1, jobs)
        self.lock = threading.Lock()
        self.taking = threading.Lock()
        self.own_free = True
        self.read_fd = self.write_fd = None
        self.spare = None
        flags = os.environ.get("MAKEFLAGS", "")
        fifo = re.search(r"--jobserver-auth=fifo:(\S+)", flags)
        pipe = re.search(r"--jobserver-auth=(\d+),(\d+)", flags)
        if fifo:
            self.read_fd = self.write_fd = os.open(fifo.group(1), os.O_RDWR | os.O_NONBLOCK)
        elif pipe and all(self._open(int(fd)) for fd in pipe.groups()):
            self.read_fd, self.write_fd = int(pipe.group(1)), int(pipe.group(2))
        else:
            self.spare = threading.Semaphore(self.jobs - 1)
        # Hide the job server from the jobs. The slots held for a job already count its
        # processes, and a tool that joins the job server by itself (SymbiYosys does) would
        # take more on top of them.
        if flags:
            os.environ["MAKEFLAGS"] = re.sub(r"\s*(-j\d*|--jobserver-(auth|fds)=\S+)", "", flags)

    @staticmethod
    def _open(fd):
        try:
            os.fstat(fd)
            return True
        except OSError:
            return False

    @property
    def shared(self):
        return self.read_fd is not None

    def take(self, count=1):
        """Block until count slots are held; the result goes back through give."""
        count = min(count, self.jobs) if not self.shared else count
        held = []
        # One taker at a time, so that two jobs never each hold part of what both need
        with self.taking:
            while len(held) < count:
                with self.lock:
                    if self.own_free:
                        self.own_free = False
                        held.append(None)
                        continue
                if self.shared:
                    token = self._read()
                    if token:
                        held.append(token)
                elif self.spare.acquire(timeout=0.2):
                    held.append(b"")
        return held

    def _read(self):
        # Wait a little at a time, because this process's own slot may come free meanwhile
        select.select([self.read_fd], [], [], 0.2)
        try:
            token = os.read(self.read_fd, 1)
        except (BlockingIOError, InterruptedError):
            return None
        if not token:
            raise RuntimeError("the job server closed its slots")
        return token

    def give(self, held):
        for token in held:
            if token is None:
                with self.lock:
                    self.own_free = True
            elif self.shared:
                os.write(self.write_fd, token)
            else:
                self.spare.release()

    def run(self, count, function, *args, **kwargs):
        held = self.take(count)
        try:
            return function(*args, **kwargs)
        finally:
            self.give(held)
