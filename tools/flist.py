#!/usr/bin/env python3
"""Print the source files that a file list names, following nested -f lists."""

import sys


def expand(path, seen):
    if path in seen:
        return []
    seen.add(path)
    files = []
    with open(path, encoding="utf-8") as handle:
        words = []
        for line in handle:
            words += line.split("//", 1)[0].split()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            files += expand(words[index + 1], seen)
            index += 2
            continue
        if word == "-v":
            files.append(words[index + 1])
            index += 2
            continue
        if not word.startswith(("+", "-")):
            files.append(word)
        index += 1
    return files


def main():
    seen = set()
    for path in sys.argv[1:]:
        for name in expand(path, seen):
            print(name)


if __name__ == "__main__":
    main()
