#!/usr/bin/env python3
"""Run a list of commands in job slots of the calling make's job server."""

import os
import queue
import select
import subprocess
import sys
import threading


class Slots:
    def __init__(self):
        self.fifo = None
        self.own_free = True
        self.lock = threading.Lock()
        for word in os.environ.get("MAKEFLAGS", "").split():
            if word.startswith("--jobserver-auth=fifo:"):
                path = word.split(":", 1)[1]
                if os.path.exists(path):
                    self.fifo = os.open(path, os.O_RDWR | os.O_NONBLOCK)

    def take(self, work):
        # Take the caller's own slot when it is free, or a token, and stop waiting once the
        # work has run out. A token is read without blocking after select, so no token is
        # lost and no reader blocks on one another took.
        if self.fifo is None:
            return b""
        while not work.empty():
            with self.lock:
                if self.own_free:
                    self.own_free = False
                    return b""
            ready, _, _ = select.select([self.fifo], [], [], 0.2)
            if ready:
                try:
                    token = os.read(self.fifo, 1)
                except BlockingIOError:
                    token = b""
                if token:
                    return token
        return None

    def give(self, token):
        if token == b"":
            with self.lock:
                self.own_free = True
        elif token:
            os.write(self.fifo, token)


def worker(slots, work, command, failures):
    # Keep one slot until the list is done, so that a slot freed between two commands is
    # not taken by another stage that then holds it for minutes
    token = slots.take(work)
    if token is None:
        return
    try:
        while True:
            try:
                words = work.get_nowait()
            except queue.Empty:
                break
            if subprocess.call(command + words) != 0:
                failures.append(words)
    finally:
        slots.give(token)


def main():
    # Arguments: the number of commands at a time, then the command; each line of the
    # standard input adds its words to one run of the command
    jobs = max(1, int(sys.argv[1]))
    command = sys.argv[2:]
    work = queue.Queue()
    for line in sys.stdin:
        if line.split():
            work.put(line.split())

    # Start the workers and wait for the list to drain
    slots = Slots()
    failures = []
    threads = [
        threading.Thread(target=worker, args=(slots, work, command, failures))
        for _ in range(jobs)
    ]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
