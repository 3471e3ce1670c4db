#!/usr/bin/env python3
"""Prints one line per proof of the given SymbiYosys files: the file and a task name, or the file
alone where it has no [tasks] section. Fails on a file it cannot read or an empty [tasks] section."""
import sys


def tasks(path):
    names, section, has_tasks = [], None, False
    with open(path, encoding="utf-8") as sby:
        for line in sby:
            text = line.split("#", 1)[0].strip()
            if text.startswith("[") and text.endswith("]"):
                section = text[1:-1].strip()
                has_tasks = has_tasks or section == "tasks"
            elif section == "tasks" and text and text != "--":
                # A task line is its name, then optional tags ("name: tags" or "name tags").
                names.append(text.replace(":", " ").split()[0])
    if has_tasks and not names:
        sys.exit(f"sby_tasks: {path}: empty [tasks] section")
    return names if has_tasks else [None]


def main():
    if len(sys.argv) < 2:
        sys.exit("sby_tasks: no .sby file given")
    for path in sys.argv[1:]:
        for name in tasks(path):
            print(path if name is None else f"{path} {name}")


if __name__ == "__main__":
    main()
