#!/usr/bin/env python3
"""Runs a case or vector generator many times from one warm process."""

import atexit
import itertools
import json
import os
import runpy
import select
import signal
import subprocess
import sys
import threading
import traceback

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


# Server side

def run_script(script, argv, log_path):
    """Runs script as __main__ with argv and its output in log_path; returns the exit code."""
    saved_argv, saved_path = sys.argv, list(sys.path)
    sys.argv = [script] + argv
    sys.path.insert(0, os.path.dirname(os.path.abspath(script)))
    sys.stdout.flush()
    sys.stderr.flush()
    saved_fds = os.dup(1), os.dup(2)
    log = os.open(log_path, os.O_WRONLY | os.O_CREAT | os.O_APPEND, 0o644)
    os.dup2(log, 1)
    os.dup2(log, 2)
    os.close(log)
    code = 0
    try:
        runpy.run_path(script, run_name="__main__")
    except SystemExit as stop:
        if isinstance(stop.code, str):
            print(stop.code, file=sys.stderr)
        code = stop.code if isinstance(stop.code, int) else int(stop.code is not None)
    except BaseException:
        traceback.print_exc()
        code = 1
    finally:
        sys.stdout.flush()
        sys.stderr.flush()
        for target, saved in zip((1, 2), saved_fds):
            os.dup2(saved, target)
            os.close(saved)
        sys.argv = saved_argv
        sys.path[:] = saved_path
    return code


def serve(script):
    """Takes one JSON request a line on stdin and answers 'started ID PID' and 'done ID CODE'.

    galois compiles its field arithmetic with numba the first time a process uses it, which costs a
    generator about ten times its own work. So the server runs the first request itself and every
    later one in a forked child, which finds that code compiled. Each run is the script run as
    __main__ with its own arguments, and its files are the same as from a fresh process.
    """
    channel = os.fdopen(os.dup(1), "w", buffering=1)
    warm = False
    children = {}
    pending = b""
    reading = True
    while reading or children:
        while children:
            pid, status = os.waitpid(-1, 0 if not reading else os.WNOHANG)
            if pid == 0:
                break
            channel.write(f"done {children.pop(pid)} {os.waitstatus_to_exitcode(status)}\n")
        if not reading:
            continue
        if not select.select([0], [], [], 0.05)[0]:
            continue
        data = os.read(0, 1 << 16)
        if not data:
            reading = False
            continue
        pending += data
        while b"\n" in pending:
            line, pending = pending.split(b"\n", 1)
            request = json.loads(line)
            if not warm:
                # The first run compiles what the later ones share
                channel.write(f"started {request['id']} {os.getpid()}\n")
                code = run_script(script, request["argv"], request["log"])
                channel.write(f"done {request['id']} {code}\n")
                warm = True
                continue
            pid = os.fork()
            if pid == 0:
                channel.close()
                os.close(0)
                os._exit(run_script(script, request["argv"], request["log"]))
            children[pid] = request["id"]
            channel.write(f"started {request['id']} {pid}\n")


# Runner side

class Server:
    """One warm server of a generator script, shared by the threads of a runner."""

    def __init__(self, script, env):
        self.script = script
        self.env = env
        self.lock = threading.Lock()
        self.process = None
        self.numbers = itertools.count()
        self.requests = {}

    def start(self):
        self.process = subprocess.Popen([sys.executable, os.path.abspath(__file__), "--serve", self.script],
                                        cwd=ROOT, env=self.env, stdin=subprocess.PIPE, stdout=subprocess.PIPE,
                                        text=True, bufsize=1, start_new_session=True)
        threading.Thread(target=self.read, args=(self.process,), daemon=True).start()

    def read(self, process):
        for line in process.stdout:
            words = line.split()
            if len(words) != 3 or words[0] not in ("started", "done"):
                continue
            kind, number, value = words
            with self.lock:
                request = self.requests.get(int(number))
            if request is None:
                continue
            if kind == "started":
                request["pid"] = int(value)
            else:
                request["code"] = int(value)
                request["done"].set()
        # The server is gone: its open requests fail
        with self.lock:
            for request in self.requests.values():
                if not request["done"].is_set():
                    request["code"] = 1
                    request["lost"] = True
                    request["done"].set()

    def run(self, argv, log_path, timeout):
        """Runs the generator with argv into log_path; returns its exit code, or None on time-out."""
        with self.lock:
            if self.process is None or self.process.poll() is not None:
                self.start()
            number = next(self.numbers)
            request = {"done": threading.Event(), "pid": None, "code": None, "lost": False}
            self.requests[number] = request
            self.process.stdin.write(json.dumps({"id": number, "argv": argv, "log": log_path}) + "\n")
            self.process.stdin.flush()
        finished = request["done"].wait(timeout)
        with self.lock:
            del self.requests[number]
            if not finished:
                self.stop_run(request["pid"])
        if request["lost"]:
            with open(log_path, "a") as log:
                log.write("the generator server ended before this run finished\n")
        return request["code"] if finished else None

    def stop_run(self, pid):
        """Ends a run that timed out. A run inside the server itself takes the server with it."""
        if pid is None or pid == self.process.pid:
            os.killpg(self.process.pid, signal.SIGKILL)
            self.process = None
        else:
            try:
                os.kill(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

    def close(self):
        if self.process is not None and self.process.poll() is None:
            self.process.stdin.close()
            self.process.wait()


_servers = {}
_servers_lock = threading.Lock()


def server(script, env):
    """The warm server of a generator script, started on first use."""
    with _servers_lock:
        if script not in _servers:
            _servers[script] = Server(script, env)
        return _servers[script]


@atexit.register
def _close_servers():
    for each in _servers.values():
        each.close()


if __name__ == "__main__":
    if len(sys.argv) != 3 or sys.argv[1] != "--serve":
        sys.exit("usage: gen_server.py --serve SCRIPT")
    serve(sys.argv[2])
