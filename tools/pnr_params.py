#!/usr/bin/env python3
"""Parameters of a layout unit, read by slang from its instance in tmk_top."""

import functools
import json
import re
import subprocess
import sys

LITERAL = re.compile(r"^(-?)(\d+)'(s?)([dhbo])([0-9a-fA-F_]+)$")
BASES = {"d": 10, "h": 16, "b": 2, "o": 8}
ADDRESS = re.compile(r"^\d+ ")
ALIAS = re.compile(r"^(\w+)\.(\w+)$")


def fail(message):
    print(f"pnr_params: {message}", file=sys.stderr)
    sys.exit(1)


def sources(root):
    with open(f"{root}/syn/tmk_syn.f") as handle:
        names = [line.strip() for line in handle if line.strip() and not line.startswith("//")]
    return [f"{root}/{name}" for name in names] + [f"{root}/syn/asap7/fakeram7_bb.sv"]


# Type parameters are resolved through the parents, so each scope is elaborated once
@functools.lru_cache(maxsize=None)
def parameters(root, top, scope, overrides):
    """Module name, and name -> (kind, value, local, type) of every parameter of the body at scope"""
    command = ["slang", "-q", "--top", top, *sources(root), "--ast-json", "-", "--ast-json-scope", scope]
    for name, value in overrides:
        command += ["-G", f"{name}={value}"]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        fail(f"slang failed on {scope}:\n{result.stderr}{result.stdout}")
    if not result.stdout.strip():
        fail(f"no instance {scope} in the elaboration of {top}")
    body = json.loads(result.stdout).get("body")
    if not isinstance(body, dict):
        fail(f"{scope} is not an instance with a body")
    found = {}
    for member in body.get("members", []):
        if member.get("kind") == "Parameter":
            found[member["name"]] = ("value", member.get("value"), member.get("isLocal"), member.get("type"))
        elif member.get("kind") == "TypeParameter":
            kind_type = ADDRESS.sub("", str(member.get("type")))
            found[member["name"]] = ("type", kind_type, member.get("isLocal"), None)
    if top == "tmk_top":
        for name, (kind, value, local, _) in found.items():
            if kind == "type":
                found[name] = (kind, resolve(root, scope, value), local, None)
    return body.get("name"), found


def resolve(root, scope, type_name):
    """A type parameter handed down from the parent as one of its own, as the parent got it"""
    match = ALIAS.match(type_name)
    if match is None or "." not in scope:
        return type_name
    parent = scope.rsplit(".", 1)[0]
    module, given = parameters(root, "tmk_top", parent, ())
    entry = given.get(match.group(2))
    if module != match.group(1) or entry is None or entry[0] != "type":
        return type_name
    return entry[1]


def decimal(name, value, kind_type):
    match = LITERAL.match(str(value))
    if match is None or "::" in str(kind_type):
        fail(f"parameter {name} = {value} ({kind_type}) is not an integer the flow can take")
    sign, _, _, base, digits = match.groups()
    return int(sign + digits.replace("_", ""), BASES[base])


def flow_params(root, module, instance):
    """Name Value pairs of the parameters in which the instance differs from the module's defaults"""
    name, given = parameters(root, "tmk_top", instance, ())
    if name != module:
        fail(f"{instance} is an instance of {name}, not of {module}")
    _, defaults = parameters(root, module, module, ())
    pairs = []
    for param, (kind, value, local, kind_type) in given.items():
        if local or defaults.get(param, (None, None))[1] == value:
            continue
        if kind == "type":
            fail(f"type parameter {param} of {instance} differs from its default")
        pairs.append(f"{param} {decimal(param, value, kind_type)}")
    return " ".join(pairs)


def check(root, module, instance, words):
    """The module alone with the given parameters has every parameter of the instance"""
    if len(words) % 2:
        fail(f"odd parameter list {words}")
    overrides = tuple(zip(words[0::2], words[1::2]))
    _, given = parameters(root, "tmk_top", instance, ())
    _, alone = parameters(root, module, module, overrides)
    differ = [
        f"{param} is {alone.get(param, ('', 'missing'))[1]} in the flow and {entry[1]} in {instance}"
        for param, entry in given.items()
        if alone.get(param, (None, None))[1] != entry[1]
    ]
    differ += [f"{param} is not a parameter of {instance}" for param in alone if param not in given]
    if differ:
        print(f"FAIL pnr-params {module} as {instance}")
        for line in differ:
            print(f"  {line}")
        return 1
    print(f"PASS pnr-params {module} as {instance} ({len(given)} parameters, given: {' '.join(words) or 'none'})")
    return 0


def main(argv):
    if len(argv) >= 4 and argv[0] == "--check":
        return check(argv[1], argv[2], argv[3], argv[4:])
    if len(argv) == 3:
        print(flow_params(*argv))
        return 0
    fail("usage: pnr_params.py ROOT MODULE INSTANCE, or --check ROOT MODULE INSTANCE [NAME VALUE ...]")


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
