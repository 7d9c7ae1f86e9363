#!/usr/bin/env python3
"""Signed-select check of the synthesized build"""

import argparse
import json
import re
import subprocess
import sys
import time

# The synthesis front end (slang 11.0.0 behind Yosys read_slang) types a bit-
# or part-select of a signed named type, or of a field of one, as signed,
# where IEEE 1800-2017 sections 7.4.1 and 11.8.1 make every select unsigned.
# Such a select fails here wherever the two readings can give different bits:
# it is sign-extended, it is an operand of arithmetic, of an ordering compare
# or of an arithmetic right shift, or it is an index. Unrecognised contexts
# fail too, so a change of the AST or of the RTL is never passed unseen.

INTEGER_WIDTHS = {
    "byte": 8, "shortint": 16, "int": 32, "integer": 32, "longint": 64, "time": 64,
}
SIGNED_INTEGERS = {"byte", "shortint", "int", "integer", "longint"}

EQUALITY_OPS = {
    "Equality", "Inequality", "CaseEquality", "CaseInequality",
    "WildcardEquality", "WildcardInequality",
}
LOGICAL_OPS = {"LogicalAnd", "LogicalOr", "LogicalImplication", "LogicalEquivalence"}
BITWISE_OPS = {"BinaryAnd", "BinaryOr", "BinaryXor", "BinaryXnor"}
SHIFT_OPS = {"LogicalShiftLeft", "LogicalShiftRight", "ArithmeticShiftLeft"}
REDUCTION_OPS = {
    "BitwiseAnd", "BitwiseOr", "BitwiseXor", "BitwiseNand", "BitwiseNor", "BitwiseXnor",
    "LogicalNot",
}
# System functions whose result does not depend on the signedness of the argument
NEUTRAL_SYSTEM_CALLS = {
    "$unsigned", "$signed", "$bits", "$countones", "$onehot", "$onehot0", "$isunknown",
}
CONDITION_PARENTS = {"Conditional", "ConditionalOp", "WhileLoop", "DoWhileLoop", "ForLoop"}

SCALAR_TYPE = re.compile(r"^(logic|bit|reg)( signed)?((?:\[-?\d+:-?\d+\])*)$")
ALIAS_TYPE = re.compile(r"^(\d+) \S+$")
DIMENSION = re.compile(r"\[(-?\d+):(-?\d+)\]")


class Types:
    """Widths and signedness of the type strings of slang's AST dump"""

    def __init__(self):
        self.symbols = {}

    def add(self, node):
        if node.get("kind") in ("TypeAlias", "EnumType", "PackedStructType") and "addr" in node:
            self.symbols[node["addr"]] = node

    def resolve(self, text, depth=0):
        text = text.strip()
        match = ALIAS_TYPE.match(text)
        if not match or depth > 20:
            return text
        symbol = self.symbols.get(int(match.group(1)))
        if symbol is None:
            return None
        if symbol["kind"] == "TypeAlias":
            return self.resolve(symbol["target"], depth + 1)
        if symbol["kind"] == "EnumType":
            return self.enum_base(symbol)
        return None

    def enum_base(self, symbol):
        for member in symbol.get("members", []):
            initializer = member.get("initializer")
            if isinstance(initializer, dict) and "type" in initializer:
                return self.resolve(initializer["type"])
        return None

    def width(self, text):
        text = self.resolve(text)
        if text is None:
            return None
        base = text.replace(" unsigned", "")
        if base in INTEGER_WIDTHS:
            return INTEGER_WIDTHS[base]
        match = SCALAR_TYPE.match(text)
        if match:
            bits = 1
            for left, right in DIMENSION.findall(match.group(3)):
                bits *= abs(int(left) - int(right)) + 1
            return bits
        if text.startswith("struct packed{"):
            body, _, rest = text[len("struct packed{"):].partition("}")
            if DIMENSION.search(rest):
                return None
            bits = 0
            for member in filter(None, body.split(";")):
                member_width = self.width(member.rsplit(" ", 1)[0])
                if member_width is None:
                    return None
                bits += member_width
            return bits
        return None

    def signed(self, text):
        text = self.resolve(text)
        if text is None:
            return None
        if text in SIGNED_INTEGERS:
            return True
        match = SCALAR_TYPE.match(text)
        if match:
            return match.group(2) is not None
        return None


def signed_select(node):
    """A packed select that slang typed signed"""
    if node.get("kind") not in ("ElementSelect", "RangeSelect"):
        return False
    value_type = node.get("value", {}).get("type", "")
    # Keep element selects of unpacked arrays, whose elements may be signed
    if "$" in value_type:
        return False
    match = SCALAR_TYPE.match(node.get("type", ""))
    return bool(match and match.group(2))


def judge(select, ancestors, types):
    """Return None when both readings give the same bits, otherwise the reason"""
    child = select
    for index, (parent, key) in enumerate(ancestors):
        kind = parent.get("kind")

        # Check conversions by width
        if kind == "Conversion":
            source = types.width(child["type"])
            target = types.width(parent["type"])
            if source is None or target is None:
                return f"converted to {type_name(parent['type'])}, whose width is not known here"
            if target > source:
                return f"sign-extended from {source} to {target} bits ({type_name(parent['type'])})"
            if target < source or types.signed(parent["type"]) is False:
                return None
            child = parent
            continue

        # Check binary operators
        if kind == "BinaryOp":
            op = parent.get("op")
            if op in EQUALITY_OPS or op in LOGICAL_OPS:
                return None
            if op in BITWISE_OPS:
                child = parent
                continue
            if op in SHIFT_OPS and key == "left":
                child = parent
                continue
            if op in SHIFT_OPS or op == "ArithmeticShiftRight" and key == "right":
                return f"shift amount of {op}"
            return f"operand of {op}"

        # Check unary operators
        if kind == "UnaryOp":
            op = parent.get("op")
            if op in REDUCTION_OPS:
                return None
            if op in ("BitwiseNot", "Plus"):
                child = parent
                continue
            return f"operand of unary {op}"

        # Follow the arms of a conditional operator, pass its condition
        if kind == "ConditionalOp" and key in ("left", "right"):
            child = parent
            continue

        # Pass conditions, wrapped in a keyless object by slang
        if kind is None and key == "expr" and index + 1 < len(ancestors):
            outer, outer_key = ancestors[index + 1]
            if outer_key == "conditions" and outer.get("kind") in CONDITION_PARENTS:
                return None
            return f"in an unrecognised {outer.get('kind')}.{outer_key} context"
        if kind in CONDITION_PARENTS and key in ("conditions", "stopExpr", "cond"):
            return None

        # Check selects of the select and indices
        if kind in ("ElementSelect", "RangeSelect"):
            if key == "value":
                return None
            return "used as an index"

        # Pass self-determined concatenation operands
        if kind in ("Concatenation", "Replication"):
            return None

        # Check assignments, a conversion is in between unless the types match
        if kind == "Assignment":
            if key == "right" and parent.get("op"):
                return f"operand of a compound {parent['op']} assignment"
            return None

        # Check calls, a user function converts to its formal argument
        if kind == "Call":
            routine = str(parent.get("subroutine", ""))
            name = routine.split(" ", 1)[-1]
            if not name.startswith("$") or name in NEUTRAL_SYSTEM_CALLS:
                return None
            return f"argument of {name}"

        return f"in an unrecognised {kind}.{key} context"
    return "at the top of the AST"


def walk(root, types):
    """Yield every signed select with its ancestors, nearest first"""
    stack = [(root, None)]
    while stack:
        node, ancestors = stack.pop()
        if isinstance(node, list):
            for item in reversed(node):
                stack.append((item, ancestors))
            continue
        if not isinstance(node, dict):
            continue
        types.add(node)
        if signed_select(node):
            chain = []
            link = ancestors
            while link is not None:
                chain.append(link[:2])
                link = link[2]
            yield node, chain
        for key, value in node.items():
            if isinstance(value, (dict, list)):
                stack.append((value, (node, key, ancestors)))


def type_name(text):
    return ALIAS_TYPE.sub(lambda match: text.split(" ", 1)[1], text)


def location(node):
    return f"{node.get('source_file_start', '?')}:{node.get('source_line_start', '?')}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("top")
    parser.add_argument("lists", nargs="+", help="file lists of the build, package first")
    parser.add_argument("--models", nargs="*", default=[], help="macro models read with the build")
    args = parser.parse_args()
    start = time.time()

    # Dump the AST as synthesis reads the build
    command = ["slang", "--top", args.top, "-DSYNTHESIS", "-q", "--error-limit", "20",
               "--ast-json", "-", "--ast-json-source-info"]
    for file_list in args.lists:
        command += ["-f", file_list]
    command += args.models
    print(f"lint: slang --ast-json {args.top} with SYNTHESIS defined", flush=True)
    try:
        result = subprocess.run(command, capture_output=True, text=True, check=False)
    except FileNotFoundError:
        print("lint: slang is not on PATH", file=sys.stderr)
        return 1
    if result.returncode != 0:
        sys.stderr.write(result.stderr)
        print(f"lint: slang failed on {args.top} with status {result.returncode}", file=sys.stderr)
        return 1
    try:
        root = json.loads(result.stdout)
    except json.JSONDecodeError as error:
        print(f"lint: the AST dump of {args.top} does not parse: {error}", file=sys.stderr)
        return 1

    # Collect the signed selects in every elaborated body
    types = Types()
    found = list(walk(root, types))
    selects = sum(1 for _ in iter_kinds(root, ("ElementSelect", "RangeSelect")))
    if selects == 0:
        print(f"lint: no selects in the AST dump of {args.top}", file=sys.stderr)
        return 1

    # Judge each source location over all its elaborations
    verdicts = {}
    for node, ancestors in found:
        reason = judge(node, ancestors, types)
        where = location(node)
        if reason is not None:
            verdicts.setdefault(where, set()).add(reason)
        else:
            verdicts.setdefault(where, set())
    failures = {where: reasons for where, reasons in verdicts.items() if reasons}
    for where in sorted(verdicts):
        if where in failures:
            for reason in sorted(failures[where]):
                print(f"{where}: error: select typed signed by slang is {reason}")
        else:
            print(f"lint: {where} signed select passes, same bits under both readings")

    seconds = time.time() - start
    if failures:
        print(f"lint: {len(failures)} of {len(verdicts)} signed select locations of {args.top} "
              f"can read differently in synthesis, pass them through $unsigned ({seconds:.1f} s)",
              file=sys.stderr)
        return 1
    print(f"lint: signed selects of {args.top} clean, {selects} selects, {len(found)} typed signed "
          f"at {len(verdicts)} locations ({seconds:.1f} s)")
    return 0


def iter_kinds(root, kinds):
    stack = [root]
    while stack:
        node = stack.pop()
        if isinstance(node, list):
            stack.extend(node)
        elif isinstance(node, dict):
            if node.get("kind") in kinds:
                yield node
            stack.extend(value for value in node.values() if isinstance(value, (dict, list)))


if __name__ == "__main__":
    sys.exit(main())
