"""Loader for dv/known_issues.txt, whose header gives the line format."""

import re

ENTRY_RE = re.compile(r"^(test|target|feature|weakness)\s+(\S.*?)\s*:\s+(\S.*)$")


class KnownIssuesError(Exception):
    pass


def load(path):
    """Return {"test": {name: reason}, "target": [...], "feature": [...], "weakness": [...]}."""
    issues = {"test": {}, "target": [], "feature": [], "weakness": []}
    try:
        handle = open(path, encoding="utf-8")
    except OSError as error:
        raise KnownIssuesError(f"{path}: {error.strerror}") from error
    with handle:
        for number, line in enumerate(handle, start=1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = ENTRY_RE.match(text)
            if not match:
                raise KnownIssuesError(f"{path}:{number}: not of the form 'test|target|feature|weakness WHAT: reason': {text}")
            kind, what, reason = match.groups()
            if kind == "test":
                if " " in what:
                    raise KnownIssuesError(f"{path}:{number}: a test name has no spaces: {what}")
                if what in issues["test"]:
                    raise KnownIssuesError(f"{path}:{number}: test {what} is listed twice")
                issues["test"][what] = reason
            else:
                issues[kind].append((what, reason))
    return issues


def named(entries, prefix):
    """{name: reason} of the entries whose WHAT reads "PREFIX NAME", as "mutant M003"."""
    return {what[len(prefix):].strip(): reason for what, reason in entries
            if what.startswith(prefix + " ")}
