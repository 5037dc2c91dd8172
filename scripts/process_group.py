# ============================================================================
# process_group.py : commands run in process groups, killed on a time-out
# ============================================================================

import os
import signal
import subprocess
import threading

LIVE = {}
LIVE_LOCK = threading.Lock()
stopping = False


def run_group(command, timeout, out=None, cwd=None, env=None):
    """Runs a command as the leader of its own process group. Returns the exit code, or
    None when the group was killed on a time-out, and stdout and stderr when out is not
    given."""
    with LIVE_LOCK:
        if stopping:
            return None, "", ""
        process = subprocess.Popen(command, cwd=cwd, env=env, stdout=out or subprocess.PIPE,
                                   stderr=subprocess.STDOUT if out else subprocess.PIPE,
                                   text=True, start_new_session=True)
        LIVE[process.pid] = process
    timed_out = False
    try:
        output, errors = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        timed_out = True
    finally:
        # Make, the compiler, eqy's solvers and a testbench's helpers run below the
        # leader, so the whole group is killed, not only the process that was started
        if timed_out or process.returncode is None:
            kill_group(process)
            process.communicate()
        with LIVE_LOCK:
            LIVE.pop(process.pid, None)
    if timed_out:
        return None, "", ""
    return process.returncode, output or "", errors or ""


def kill_group(process):
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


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
