"""File locks between pytest workers"""

import fcntl
from contextlib import contextmanager
from pathlib import Path


@contextmanager
def exclusive(path, label):
    """Hold the lock file path, so that one process at a time makes what it guards."""
    path = Path(path)
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "w") as handle:
        try:
            fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
        except BlockingIOError:
            print(f"{label}: waiting for another process", flush=True)
            fcntl.flock(handle, fcntl.LOCK_EX)
        yield
