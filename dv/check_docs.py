#!/usr/bin/env python3
"""Parse every reStructuredText document and fail on any warning or error."""

import glob
import io
import sys

import docutils.core


def check(path):
    stream = io.StringIO()
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    docutils.core.publish_doctree(
        text,
        source_path=path,
        settings_overrides={"report_level": 2, "halt_level": 5, "warning_stream": stream},
    )
    return [line for line in stream.getvalue().splitlines() if line.strip()]


def main():
    paths = sorted(set(sys.argv[1:] or glob.glob("*.rst") + glob.glob("**/*.rst", recursive=True)))
    paths = [p for p in paths if not p.startswith("build/")]
    problems = 0
    for path in paths:
        for line in check(path):
            print(line)
            problems += 1
    print(f"documents: {len(paths)} read, {problems} problem lines")
    return 1 if problems or not paths else 0


if __name__ == "__main__":
    sys.exit(main())
