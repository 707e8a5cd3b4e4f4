#!/usr/bin/env python3
"""Read the .f file lists and answer questions about them."""

import argparse
import os
import re
import sys

MODULE_RE = re.compile(r"^\s*module\s+(?:automatic\s+|static\s+)?([A-Za-z_]\w*)")
SOURCE_SUFFIXES = (".sv", ".v", ".svh", ".vh")


class FileListError(Exception):
    pass


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    lines = []
    for line in text.splitlines():
        line = re.sub(r"//.*", "", line)
        if line.lstrip().startswith("#"):
            continue
        lines.append(line)
    return "\n".join(lines)


def parse(path, result=None, stack=()):
    """Sources, include folders and defines of a list, nested lists expanded.

    Paths inside -f lists are relative to the current folder, and inside -F
    lists relative to the list itself, as Verilator and slang read them.
    """
    if result is None:
        result = {"sources": [], "incdirs": [], "defines": [], "lists": []}
    if path in stack:
        raise FileListError(f"{path}: includes itself through {' -> '.join(stack)}")
    if not os.path.isfile(path):
        where = f" (from {stack[-1]})" if stack else ""
        raise FileListError(f"{path}: no such file list{where}")
    result["lists"].append(path)
    with open(path, encoding="utf-8") as handle:
        words = strip_comments(handle.read()).split()
    index = 0
    while index < len(words):
        word = words[index]
        index += 1

        def argument():
            nonlocal index
            if index >= len(words):
                raise FileListError(f"{path}: {word} needs an argument")
            index += 1
            return words[index - 1]

        if word in ("-f", "-F"):
            name = argument()
            if word == "-F":
                name = os.path.normpath(os.path.join(os.path.dirname(path), name))
            parse(name, result, stack + (path,))
        elif word.startswith("+incdir+"):
            result["incdirs"].extend(d for d in word[len("+incdir+"):].split("+") if d)
        elif word == "-I":
            result["incdirs"].append(argument())
        elif word.startswith("-I"):
            result["incdirs"].append(word[2:])
        elif word.startswith("+define+"):
            result["defines"].extend(d for d in word[len("+define+"):].split("+") if d)
        elif word == "-D":
            result["defines"].append(argument())
        elif word.startswith("-D"):
            result["defines"].append(word[2:])
        elif word in ("-v",):
            result["sources"].append(argument())
        elif word.startswith("-") or word.startswith("+"):
            raise FileListError(f"{path}: option {word} is not understood here")
        else:
            result["sources"].append(word)
    return result


def modules_in(sources):
    names = []
    for source in sources:
        if not os.path.isfile(source):
            raise FileListError(f"{source}: listed but missing")
        with open(source, encoding="utf-8") as handle:
            text = strip_comments(handle.read())
        for line in text.splitlines():
            match = MODULE_RE.match(line)
            if match:
                names.append(match.group(1))
    return names


def check_waiver_file(path):
    """Every waiver line must carry its reason as a // comment."""
    problems = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            code = line.split("//", 1)[0].strip()
            if not code or code == "`verilator_config" or code.startswith("/*"):
                continue
            reason = line.split("//", 1)[1].strip() if "//" in line else ""
            if len(reason) < 3:
                problems.append(f"{path}:{number}: waiver without a reason: {line.strip()}")
    return problems


def composed_list(common, unit_lists, top):
    """The whole design's list: the common list once, then each unit's own sources."""
    shared = set(parse(common)["sources"])
    lines = [f"-f {common}"]
    lines += [f"+incdir+{folder}" for folder in dict.fromkeys(parse(common)["incdirs"])]
    seen = set(shared)
    for unit_list in unit_lists:
        for source in parse(unit_list)["sources"]:
            if source not in seen:
                seen.add(source)
                lines.append(source)
    lines.append(top)
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    for name in ("sources", "incdirs", "modules", "lists"):
        command = sub.add_parser(name)
        command.add_argument("filelists", nargs="+")
    waivers = sub.add_parser("check-waivers")
    waivers.add_argument("file")
    compose = sub.add_parser("compose")
    compose.add_argument("--common", required=True)
    compose.add_argument("--top", required=True)
    compose.add_argument("filelists", nargs="+")
    args = parser.parse_args()

    try:
        if args.command == "compose":
            print(composed_list(args.common, args.filelists, args.top), end="")
            return 0
        if args.command == "check-waivers":
            problems = check_waiver_file(args.file)
            for problem in problems:
                print(problem, file=sys.stderr)
            return 1 if problems else 0

        result = None
        for filelist in args.filelists:
            result = parse(filelist, result)
        if args.command == "sources":
            print("\n".join(s for s in result["sources"] if s.endswith(SOURCE_SUFFIXES)))
        elif args.command == "lists":
            print("\n".join(result["lists"]))
        elif args.command == "incdirs":
            print("\n".join(dict.fromkeys(result["incdirs"])))
        else:
            names = modules_in(result["sources"])
            if not names:
                raise FileListError(f"{' '.join(args.filelists)}: no module found")
            print("\n".join(names))
    except (FileListError, OSError) as error:
        print(f"filelist: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
