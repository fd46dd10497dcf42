#!/usr/bin/env python3
"""Run one command in a job slot of the calling make's job server."""

import os
import select
import subprocess
import sys


def main():
    # Arguments: the folder that marks the caller's own slot, then the command
    own_dir = sys.argv[1]
    command = sys.argv[2:]
    fifo = None
    for word in os.environ.get("MAKEFLAGS", "").split():
        if word.startswith("--jobserver-auth=fifo:"):
            path = word.split(":", 1)[1]
            if os.path.exists(path):
                fifo = os.open(path, os.O_RDWR | os.O_NONBLOCK)

    # Take the caller's own slot when it is free, or a token. A token is read without
    # blocking after select, so no token is lost and no reader blocks on one another took.
    own = False
    token = b""
    while fifo is not None:
        try:
            os.mkdir(own_dir)
            own = True
            break
        except FileExistsError:
            pass
        ready, _, _ = select.select([fifo], [], [], 0.2)
        if ready:
            try:
                token = os.read(fifo, 1)
            except BlockingIOError:
                token = b""
            if token:
                break

    # Run the command and give the slot back
    try:
        status = subprocess.call(command)
    finally:
        if own:
            os.rmdir(own_dir)
        elif token:
            os.write(fifo, token)
    sys.exit(status)


if __name__ == "__main__":
    main()
