#!/usr/bin/env python3
# ============================================================================
# mutant_schema.py : every mutant row in one copy, chosen at run time
# ============================================================================
"""Each row's fault is placed in the copy as a conditional on gn_mutant_sel,
which every module that holds a fault declares and sets at time 0 from the
GN_MUTANT environment variable. With no selection each conditional gives
its original expression. A row whose change cannot be written that way is
left to the per-row copy."""

import os
import pathlib
import re

import pyslang
from pyslang import ast, syntax

SELECT = "gn_mutant_sel"

# Verilator only. pyslang checks the same text with a constant in its place.
SELECT_INIT = ('$c32("[]{ const char *text = std::getenv(\\"GN_MUTANT\\"); '
               'return text ? static_cast<IData>(std::strtoul(text, nullptr, 10)) : 0u; }()")')

MAX_ROUNDS = 6


def mutant_number(row):
    return int(row["id"][1:])


# ----------------------------------------------------------------------------
# Syntax of one file
# ----------------------------------------------------------------------------

class FileSyntax:
    def __init__(self, text):
        self.text = text
        self.tree = syntax.SyntaxTree.fromText(text)
        encoded = text.encode()
        self.chars = None
        if len(encoded) != len(text):
            self.chars = []
            for index, char in enumerate(text):
                self.chars += [index] * len(char.encode())
            self.chars.append(len(text))
        self.expressions = []
        self.assign_lefts = []
        self.modules = []
        self._walk(self.tree.root)

    def _walk(self, node):
        if isinstance(node, pyslang.parsing.Token):
            return
        kind = node.kind.name
        span = self._span(node.sourceRange)
        if kind == "ModuleDeclaration":
            self.modules.append((span, self._span(node.header.sourceRange)[1],
                                 node.header.name.valueText))
        if kind.endswith("AssignmentExpression"):
            self.assign_lefts.append(self._span(node.left.sourceRange))
        elif isinstance(node, syntax.ExpressionSyntax) and "Type" not in kind:
            self.expressions.append((span, kind))
        for child in node:
            self._walk(child)

    def _span(self, source):
        """Character offsets of a range, which slang gives in bytes."""
        start, end = source.start.offset, source.end.offset
        if self.chars is None:
            return start, end
        return self.chars[start], self.chars[end]

    def _in_brackets(self, start, offset):
        """True when offset lies inside a select of the target that begins
        at start, an index being an ordinary expression."""
        depth = 0
        for char in self.text[start:offset]:
            depth += (char == "[") - (char == "]")
        return depth > 0

    def containing(self, start, end):
        """Expressions that hold [start, end), smallest first, none of them
        an assignment target."""
        found = []
        for (low, high), kind in self.expressions:
            if low <= start and high >= end:
                if any(a <= low and high <= b and not self._in_brackets(a, low)
                       for a, b in self.assign_lefts):
                    continue
                found.append((low, high))
        return sorted(set(found), key=lambda span: span[1] - span[0])

    def module_header_end(self, start, end):
        for (low, high), header_end, name in self.modules:
            if low <= start and end <= high:
                return header_end, name
        return None, None


def line_offsets(text):
    offsets = [0]
    for match in re.finditer("\n", text):
        offsets.append(match.end())
    return offsets


def one_line(text):
    """A copy of an expression's text on a single line, so that the copy
    keeps every line of the file where it was."""
    text = re.sub(r"//[^\n]*", "", text)
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"\s*\n\s*", " ", text)


def candidate_spans(original, row):
    """Pairs of (start, end, faulty text) from the smallest expression that
    both parses agree on outward, or a reason why there is none."""
    lines = original.splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return None, "line gone"
    line = lines[index]
    body = line.rstrip("\r\n")
    indent = body[:len(body) - len(body.lstrip())]
    old = indent + row["old"]
    new = indent + row["new"]
    begin = line_offsets(original)[index]
    faulty_text = original[:begin] + new + original[begin + len(old):]

    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while (suffix < min(len(old), len(new)) - prefix
           and old[-1 - suffix] == new[-1 - suffix]):
        suffix += 1
    start = begin + prefix
    old_end = begin + len(old) - suffix
    new_end = begin + len(new) - suffix

    original_syntax = FileSyntax(original)
    faulty_syntax = FileSyntax(faulty_text)
    faulty_spans = faulty_syntax.containing(start, new_end)
    pairs = []
    for low, high in original_syntax.containing(start, old_end):
        for flow, fhigh in faulty_spans:
            if flow == low and high - old_end == fhigh - new_end:
                faulty = faulty_text[flow:fhigh]
                if original[:low] + faulty + original[high:] == faulty_text:
                    pairs.append((low, high, faulty))
                break
    if not pairs:
        return None, "no expression holds the change"
    header_end, module = original_syntax.module_header_end(pairs[0][0], pairs[0][1])
    if header_end is None:
        return None, "outside a module"
    return {"pairs": pairs, "header_end": header_end, "module": module}, None


# ----------------------------------------------------------------------------
# Writing the wrapped file
# ----------------------------------------------------------------------------

def assemble(original, placed, check):
    """placed: list of (row, start, end, faulty). Rows on the same span nest.
    Returns the text and, per row id, the span of its conditional."""
    by_span = {}
    for row, start, end, faulty in placed:
        by_span.setdefault((start, end), []).append((row, faulty))
    inserts = []
    headers = set()
    for (start, end), rows in by_span.items():
        inserts.append((start, end, rows))
    for row, start, end, faulty in placed:
        headers.add(row["_header_end"])
    edits = [(start, end, "span", rows) for start, end, rows in inserts]
    edits += [(offset, offset, "header", None) for offset in headers]
    edits.sort(key=lambda edit: (edit[0], edit[2] == "span"))

    init = "'0" if check else SELECT_INIT
    declaration = f" int unsigned {SELECT}; initial {SELECT} = {init};"
    out = []
    where = {}
    position = 0
    for start, end, kind, rows in edits:
        out.append(original[position:start])
        length = sum(len(part) for part in out)
        if kind == "header":
            out.append(declaration)
            position = start
            continue
        text = ""
        closing = ""
        opened = []
        for row, faulty in sorted(rows, key=lambda item: mutant_number(item[0])):
            opened.append((row["id"], length + len(text)))
            text += f"(({SELECT} == 32'd{mutant_number(row)}) ? ({one_line(faulty)}) : "
            closing += ")"
        text += f"({one_line(original[start:end])}){closing}"
        for row_id, offset in opened:
            where[row_id] = (offset, length + len(text))
        out.append(text)
        position = end
    out.append(original[position:])
    return "".join(out), where


# ----------------------------------------------------------------------------
# Width and legality check with the elaborated design
# ----------------------------------------------------------------------------

def _operand(expression):
    while (expression.kind == ast.ExpressionKind.Conversion
           and getattr(expression, "isImplicit", False)):
        expression = expression.operand
    return expression


def _same_type(left, right):
    unsized = ast.ExpressionKind.UnbasedUnsizedIntegerLiteral
    if left.kind == unsized or right.kind == unsized:
        return True
    return (left.type.bitWidth == right.type.bitWidth
            and left.type.isSigned == right.type.isSigned)


def check_design(sources, texts, where, tops):
    """Elaborate each module that holds a row as a top with its default
    parameters, its own body only. Returns per row id 'ok', 'width' (the
    faulty and original operands differ in size or sign), 'error' (the
    conditional does not elaborate), 'constant' (read where a constant is
    needed) or 'unseen', and the errors outside every conditional."""
    manager = pyslang.SourceManager()
    options = ast.CompilationOptions()
    options.topModules = set(tops)
    compilation = ast.Compilation(pyslang.Bag([options]))
    for path in sources:
        text = texts[path] if path in texts else path.read_text()
        compilation.addSyntaxTree(syntax.SyntaxTree.fromText(text, manager, str(path), str(path)))
    starts = {}
    for path, rows in where.items():
        text = texts[path]
        for row_id, (start, _) in rows.items():
            # the condition, because the conditional itself takes on any
            # parentheses around it
            offset = len(text[:start].encode())
            starts[(os.path.abspath(path), offset + 1)] = row_id
            starts[(os.path.abspath(path), offset + 2)] = row_id
    status = {row_id: "unseen" for rows in where.values() for row_id in rows}
    ends = {}
    for path, rows in where.items():
        text = texts[path]
        for row_id, (start, end) in rows.items():
            ends[row_id] = (os.path.abspath(path), len(text[:start].encode()),
                            len(text[:end].encode()))
    errors = []
    constant = set()
    for diag in compilation.getAllDiagnostics():
        if not diag.isError():
            continue
        name = os.path.abspath(manager.getFileName(diag.location))
        offset = diag.location.offset
        hit = [row_id for row_id, (path, start, end) in ends.items()
               if path == name and start <= offset < end]
        constant.update(hit)
        if not hit:
            errors.append((name, manager.getLineNumber(diag.location), str(diag.code)))

    def visit(node):
        if isinstance(node, ast.Symbol) and node.kind == ast.SymbolKind.Instance:
            if "." in node.hierarchicalPath:
                # the connections are the parent's expressions
                for connection in node.portConnections:
                    if connection.expression is not None:
                        connection.expression.visit(visit)
                return ast.VisitAction.Skip
        if isinstance(node, ast.Expression) and node.kind == ast.ExpressionKind.ConditionalOp:
            condition = node.conditions[0].expr if node.conditions else None
            if condition is not None and condition.syntax is not None:
                location = condition.syntax.sourceRange.start
                key = (os.path.abspath(manager.getFileName(location)), location.offset)
                row_id = starts.get(key)
                if row_id and status[row_id] in ("unseen", "ok"):
                    left, right = _operand(node.left), _operand(node.right)
                    if node.bad or left.bad or right.bad:
                        status[row_id] = "error"
                    else:
                        status[row_id] = "ok" if _same_type(left, right) else "width"
        return ast.VisitAction.Advance

    compilation.getRoot().visit(visit)
    # A selection read where a constant is needed (a parameter, or a
    # function that one calls) cannot be moved outward
    for row_id in constant:
        status[row_id] = "constant"
    return status, errors


# ----------------------------------------------------------------------------
# Placing every row
# ----------------------------------------------------------------------------

def rtl_sources(root):
    """Every file of the RTL lists, each once, in list order."""
    seen = []
    for listing in sorted((root / "rtl").glob("*.f")):
        for line in listing.read_text().split():
            if line.endswith(".sv") and line.startswith("rtl/"):
                path = root / line
                if path not in seen:
                    seen.append(path)
    return seen


def _overlaps(placed):
    """Rows whose span overlaps another's without being the same span."""
    clash = set()
    for index, (row, start, end, _) in enumerate(placed):
        for other, ostart, oend, _ in placed[:index]:
            if (start, end) != (ostart, oend) and start < oend and ostart < end:
                clash.add(row["id"] if mutant_number(row) > mutant_number(other) else other["id"])
    return clash


def place(root, rows):
    """Wrap every row that can be wrapped in the files under root. Returns
    the ids placed, a reason for each row left to a copy of its own and the
    checker's errors outside every conditional."""
    sources = rtl_sources(root)
    originals = {}
    left = {}
    chosen = {}
    for row in rows:
        path = root / row["file"]
        if path not in originals:
            originals[path] = path.read_text()
        if path not in sources:
            left[row["id"]] = "file in no RTL list"
            continue
        found, reason = candidate_spans(originals[path], row)
        if reason:
            left[row["id"]] = reason
            continue
        row["_header_end"] = found["header_end"]
        row["_module"] = found["module"]
        chosen[row["id"]] = (row, path, found["pairs"], 0)

    def check(selection):
        per_file = {}
        for row_id in selection:
            row, path, pairs, level = chosen[row_id]
            start, end, faulty = pairs[level]
            per_file.setdefault(path, []).append((row, start, end, faulty))
        texts = {}
        where = {}
        for path, placed in per_file.items():
            texts[path], where[path] = assemble(originals[path], placed, check=True)
        tops = {chosen[row_id][0]["_module"] for row_id in selection}
        return check_design(sources, texts, where, tops)

    def drop_overlaps():
        per_file = {}
        for row_id, (row, path, pairs, level) in sorted(chosen.items()):
            start, end, faulty = pairs[level]
            per_file.setdefault(path, []).append((row, start, end, faulty))
        for placed in per_file.values():
            for row_id in _overlaps(placed):
                left[row_id] = "overlaps another row's expression"
                del chosen[row_id]

    # All rows at once, then each row that failed on its own, growing its
    # span, because an error in one conditional hides the whole statement
    drop_overlaps()
    status, errors = check(list(chosen))
    for row_id in sorted(row_id for row_id, state in status.items() if state != "ok"):
        row, path, pairs, level = chosen[row_id]
        state = status[row_id]
        while state != "ok" and level + 1 < len(pairs):
            level += 1
            chosen[row_id] = (row, path, pairs, level)
            state = check([row_id])[0][row_id]
        if state != "ok":
            left[row_id] = {"width": "faulty and original widths differ",
                            "error": "conditional does not elaborate",
                            "constant": "in a constant expression",
                            "unseen": "not elaborated by the width check"}[state]
            del chosen[row_id]

    # Rows whose spans cross share no conditional, and a last joint check
    # must pass for every row
    for _ in range(MAX_ROUNDS):
        drop_overlaps()
        status, errors = check(list(chosen))
        failed = [row_id for row_id, state in status.items() if state != "ok"]
        # an error outside every conditional puts its file's rows in copies
        bad_files = {name for name, _, _ in errors}
        failed += [row_id for row_id, (row, path, _, _) in chosen.items()
                   if os.path.abspath(path) in bad_files and row_id not in failed]
        for row_id in failed:
            left[row_id] = "fails the joint check"
            del chosen[row_id]
        if not failed:
            break

    per_file = {}
    for row_id, (row, path, pairs, level) in chosen.items():
        start, end, faulty = pairs[level]
        per_file.setdefault(path, []).append((row, start, end, faulty))
    for path, placed in per_file.items():
        text, _ = assemble(originals[path], placed, check=False)
        path.write_text(text)
    return sorted(chosen), left, errors
