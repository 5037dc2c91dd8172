# ============================================================================
# process_group.py : commands run in process groups, timed and killed
# ============================================================================

import os
import signal
import subprocess
import tempfile
import threading
import time

LIVE = {}
LIVE_LOCK = threading.Lock()
stopping = False

# Every command's wall time, and the CPU time of its whole group
TOTAL = {"commands": 0, "cpu": 0.0}
TOTAL_LOCK = threading.Lock()


def run_group(command, timeout, out=None, cwd=None, env=None):
    """Runs a command as the leader of its own process group. Returns the exit code, or
    None when the group was killed on a time-out, stdout and stderr when out is not
    given, and the wall and CPU seconds of the group."""
    capture = out is None
    if capture:
        out = tempfile.TemporaryFile("w+")
        errors_file = tempfile.TemporaryFile("w+")
    started = time.monotonic()
    with LIVE_LOCK:
        if stopping:
            return None, "", "", (0.0, 0.0)
        process = subprocess.Popen(command, cwd=cwd, env=env, stdout=out,
                                   stderr=errors_file if capture else subprocess.STDOUT,
                                   text=True, start_new_session=True)
        LIVE[process.pid] = process
    timed_out = threading.Event()
    killed_cpu = [0.0]

    # The killed processes are never waited for, so their CPU time is read before
    # the kill or the time-out would hide the cost of the whole group
    def expire():
        killed_cpu[0] = group_cpu(process.pid)
        timed_out.set()
        kill_group(process)

    timer = threading.Timer(timeout, expire)
    timer.start()

    # The leader is reaped here rather than by Popen, because wait4 also gives the
    # CPU time of every descendant that its parent waited for
    try:
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
    finally:
        timer.cancel()
        with LIVE_LOCK:
            LIVE.pop(process.pid, None)
    wall = time.monotonic() - started
    cpu = max(usage.ru_utime + usage.ru_stime, killed_cpu[0])
    with TOTAL_LOCK:
        TOTAL["commands"] += 1
        TOTAL["cpu"] += cpu

    output = errors = ""
    if capture:
        out.seek(0)
        errors_file.seek(0)
        output, errors = out.read(), errors_file.read()
        out.close()
        errors_file.close()
    if timed_out.is_set():
        return None, "", "", (wall, cpu)
    return process.returncode, output, errors, (wall, cpu)


def group_cpu(group):
    """CPU seconds of the live processes of a group and of the children they reaped."""
    ticks = 0
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as stat:
                fields = stat.read().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if int(fields[2]) == group:
            ticks += sum(int(field) for field in fields[11:15])
    return ticks / os.sysconf("SC_CLK_TCK")


def kill_group(process):
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def cost(seconds):
    wall, cpu = seconds
    return f"wall {wall:.1f} s cpu {cpu:.1f} s"


def interrupt(number, frame):
    """Every run sits in a session of its own and misses the terminal's signals, so
    the groups still running are killed before the script exits."""
    global stopping
    with LIVE_LOCK:
        stopping = True
        for process in LIVE.values():
            kill_group(process)
    print(f"stopped by signal {number}, every running process group killed", flush=True)
    os._exit(128 + number)


def kill_on_signals():
    signal.signal(signal.SIGINT, interrupt)
    signal.signal(signal.SIGTERM, interrupt)
