# Job slots and processor time limits

import os
import select
import shlex
import signal
import sys
import tempfile
import threading
import time

POLL_SECONDS = 1.0
TICKS = os.sysconf("SC_CLK_TCK")

# The wall-clock back-stop, in multiples of the limit of processor time, ends
# a job that waits without using the processor
WALL_FACTOR = 5


def cores():
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


def inherited_jobserver():
    """Find make's jobserver in MAKEFLAGS and return its descriptors and flags"""
    flags = shlex.split(os.environ.get("MAKEFLAGS", ""))
    count = [flag for flag in flags if flag.startswith("-j")]
    for flag in flags:
        if not flag.startswith(("--jobserver-auth=", "--jobserver-fds=")):
            continue
        value = flag.split("=", 1)[1]
        passed = " ".join(count[-1:] + [flag])
        if value.startswith("fifo:"):
            try:
                fd = os.open(value[len("fifo:"):], os.O_RDWR | os.O_NONBLOCK)
            except OSError:
                return None
            return fd, fd, passed
        try:
            read_fd, write_fd = (int(part) for part in value.split(","))
            os.fstat(read_fd)
            os.fstat(write_fd)
        except (ValueError, OSError):
            return None
        return read_fd, write_fd, passed
    return None


own_jobservers = []


class JobSlots:
    """Slots for the jobs that a runner starts at once

    The runner holds one slot of its own and takes a jobserver token for each
    further job. Outside make it makes a jobserver with one token a core. The
    jobserver goes to every child in MAKEFLAGS, so that a child make, sby or
    runner uses the slot that it was started in and takes tokens for the rest.
    """

    def __init__(self, count=None):
        self.lock = threading.Lock()
        self.free = 1
        self.folder = None
        inherited = inherited_jobserver()
        if inherited is not None:
            self.read_fd, self.write_fd, self.makeflags = inherited
            self.source = "make's jobserver"
        else:
            count = count or cores()
            self.folder = tempfile.mkdtemp(prefix="jobs-")
            path = os.path.join(self.folder, "fifo")
            os.mkfifo(path)
            self.read_fd = self.write_fd = os.open(path, os.O_RDWR | os.O_NONBLOCK)
            os.write(self.write_fd, b"+" * (count - 1))
            self.makeflags = f"-j{count} --jobserver-auth=fifo:{path}"
            self.source = f"{count} slots of its own"
            own_jobservers.append(self)

    def close(self):
        if self.folder is not None:
            os.close(self.read_fd)
            os.unlink(os.path.join(self.folder, "fifo"))
            os.rmdir(self.folder)
            self.folder = None

    def acquire(self):
        """Wait for a slot and return its token, or None for the free slot"""
        while True:
            with self.lock:
                if self.free:
                    self.free = 0
                    return None
            # Read only a byte that select has seen, because inherited pipe
            # descriptors are shared with make and stay blocking
            ready, _, _ = select.select([self.read_fd], [], [], POLL_SECONDS)
            if ready:
                try:
                    token = os.read(self.read_fd, 1)
                except BlockingIOError:
                    token = b""
                if token:
                    return token

    def release(self, token):
        if token is None:
            with self.lock:
                self.free = 1
        else:
            os.write(self.write_fd, token)

    def slot(self):
        return Slot(self)

    def environment(self, env=None):
        env = dict(os.environ if env is None else env)
        env["MAKEFLAGS"] = self.makeflags
        env.pop("MFLAGS", None)
        return env


class Slot:
    def __init__(self, slots):
        self.slots = slots
        self.token = None

    def __enter__(self):
        self.token = self.slots.acquire()
        return self

    def __exit__(self, *exc):
        self.slots.release(self.token)
        return False


def process_table():
    """Map each parent to its children, and each process to its processor time"""
    children = {}
    seconds = {}
    for entry in os.scandir("/proc"):
        if not entry.name.isdigit():
            continue
        try:
            with open(f"/proc/{entry.name}/stat") as stat:
                fields = stat.read().rsplit(")", 1)[1].split()
        except OSError:
            continue
        pid = int(entry.name)
        children.setdefault(int(fields[1]), []).append(pid)
        # Count utime and stime, and cutime and cstime of the reaped children
        seconds[pid] = sum(int(value) for value in fields[11:15]) / TICKS
    return children, seconds


def descendants(pid, children=None):
    if children is None:
        children, _ = process_table()
    found = []
    pending = [pid]
    while pending:
        for child in children.get(pending.pop(), []):
            found.append(child)
            pending.append(child)
    return found


def tree_seconds(pid, table=None):
    children, seconds = table or process_table()
    return sum(seconds.get(process, 0.0) for process in [pid] + descendants(pid, children))


def stop_tree(pid):
    # Kill the group as well, for a child that has already left the tree
    processes = [pid] + descendants(pid)
    try:
        os.killpg(pid, signal.SIGKILL)
    except (ProcessLookupError, PermissionError):
        pass
    for process in processes:
        try:
            os.kill(process, signal.SIGKILL)
        except ProcessLookupError:
            pass


class Monitor:
    """One thread reads the process table for every watched tree of a runner"""

    def __init__(self):
        self.lock = threading.Lock()
        self.watched = set()
        self.thread = None

    def add(self, limits):
        with self.lock:
            self.watched.add(limits)
            if self.thread is None:
                self.thread = threading.Thread(target=self._run, daemon=True)
                self.thread.start()

    def remove(self, limits):
        with self.lock:
            self.watched.discard(limits)

    def _run(self):
        while True:
            time.sleep(POLL_SECONDS)
            with self.lock:
                watched = list(self.watched)
            if watched:
                table = process_table()
                for limits in watched:
                    limits.check(table)


monitor = Monitor()


class Limits:
    """Stop a process tree past its processor time or its wall-time back-stop"""

    def __init__(self, process, cpu_limit, wall_limit=None, stop=stop_tree):
        self.process = process
        self.cpu_limit = cpu_limit
        if wall_limit is None and cpu_limit is not None:
            wall_limit = WALL_FACTOR * cpu_limit
        self.wall_limit = wall_limit
        self.stop = stop
        self.started = time.monotonic()
        self.cpu = 0.0
        self.wall = 0.0
        self.reason = None
        self.lock = threading.Lock()
        self.reaped = False
        monitor.add(self)

    def check(self, table):
        with self.lock:
            if self.reaped or self.reason is not None:
                return
            self.cpu = max(self.cpu, tree_seconds(self.process.pid, table))
            wall = time.monotonic() - self.started
            if self.cpu_limit is not None and self.cpu > self.cpu_limit:
                self.reason = (f"stopped after {self.cpu:.0f} s of processor time, past its limit of "
                               f"{self.cpu_limit:.0f} s")
            elif self.wall_limit is not None and wall > self.wall_limit:
                self.reason = (f"stopped after {wall:.0f} s of wall time, past its back-stop of "
                               f"{self.wall_limit:.0f} s")
            if self.reason is not None:
                self.stop(self.process.pid)

    def wait(self):
        """Reap the process, stop watching it and return its exit status"""
        _, status, usage = os.wait4(self.process.pid, 0)
        with self.lock:
            self.reaped = True
        monitor.remove(self)
        self.process.returncode = os.waitstatus_to_exitcode(status)
        self.cpu = max(self.cpu, usage.ru_utime + usage.ru_stime)
        self.wall = time.monotonic() - self.started
        return self.process.returncode


def stop_on_signals():
    """Stop every watched tree when the runner is stopped, because the trees run in sessions of their own"""
    def stop(number, frame):
        with monitor.lock:
            watched = list(monitor.watched)
        for limits in watched:
            limits.stop(limits.process.pid)
        for slots in own_jobservers:
            slots.close()
        sys.stdout.flush()
        os._exit(128 + number)

    for number in (signal.SIGTERM, signal.SIGINT, signal.SIGHUP):
        signal.signal(number, stop)

