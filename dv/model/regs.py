# =============================================================================
# regs.py : register header parser and register script writer
# =============================================================================

import os
import re

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HEADER = os.path.join(ROOT, "include", "cpd_regs.h")

_DEFINE = re.compile(r"^\s*#\s*define\s+([A-Za-z_]\w*)(\([^)]*\))?\s+(.+?)\s*(?://.*|/\*.*)?$")
_NUMBER_SUFFIX = re.compile(r"(?<=[0-9a-fA-F])[uUlL]+\b")


class RegisterMap:
    """Every object-like #define of the header whose value evaluates to an int."""

    def __init__(self, path=HEADER):
        if not os.path.exists(path):
            raise FileNotFoundError("register header missing: %s" % path)
        self.path = path
        self.values = {}
        self.macros = {}
        raw = {}
        for line in open(path):
            match = _DEFINE.match(line)
            if not match:
                continue
            name, args, body = match.groups()
            if args:
                self.macros[name] = (args.strip("()").replace(" ", "").split(","), body)
            else:
                raw[name] = body
        for name in raw:
            value = self._eval(raw, name, set())
            if value is not None:
                self.values[name] = value

    def _eval(self, raw, name, seen):
        if name in self.values:
            return self.values[name]
        if name in seen or name not in raw:
            return None
        seen.add(name)
        body = _NUMBER_SUFFIX.sub("", raw[name])
        for ref in sorted(set(re.findall(r"\b[A-Za-z_]\w*", body)), key=len, reverse=True):
            sub = self._eval(raw, ref, seen)
            if sub is None:
                return None
            body = re.sub(r"\b%s\b" % ref, str(sub), body)
        body = re.sub(r"\(\s*u?int\d+_t\s*\)", "", body)
        try:
            value = int(eval(body, {"__builtins__": {}}, {}))
        except Exception:
            return None
        self.values[name] = value
        return value

    def get(self, *names):
        """Value of the first name present; fails loudly when none is."""
        for name in names:
            if name in self.values:
                return self.values[name]
        raise KeyError("none of %s in %s" % (", ".join(names), self.path))

    def has(self, name):
        return name in self.values


class Script:
    """Register script lines: W addr data, R addr expected mask, RN addr expected
    tolerance, # comment."""

    def __init__(self):
        self.lines = []

    def comment(self, text):
        self.lines.append("# " + text)

    def write(self, addr, data):
        self.lines.append("W %04x %08x" % (addr, data & 0xFFFFFFFF))

    def read(self, addr, expected, mask=0xFFFFFFFF):
        self.lines.append("R %04x %08x %08x" % (addr, expected & 0xFFFFFFFF, mask & 0xFFFFFFFF))

    def read_near(self, addr, expected, tolerance):
        """Both signed 16-bit halves of the read within tolerance of those of expected."""
        self.lines.append("RN %04x %08x %08x" % (addr, expected & 0xFFFFFFFF, tolerance))

    def save(self, path):
        with open(path, "w") as fh:
            fh.write("\n".join(self.lines) + "\n")
