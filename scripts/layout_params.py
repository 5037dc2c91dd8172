#!/usr/bin/env python3
# ============================================================================
# layout_params.py : parameters of a layout module from its instance
# ============================================================================

import argparse
import hashlib
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FILE_LIST = "rtl/chf_layout.f"
TOP = "chf_top"

LITERAL = re.compile(r"^(\d+)'s?([bdho])([0-9a-fA-F_]+)$")
BASES = {"b": 2, "d": 10, "h": 16, "o": 8}

# Members of the enclosing scopes read so far, by hierarchical path
SCOPES = {}


class Failure(Exception):
    pass


# ============================================================================
# Sources
# ============================================================================


def list_files(path, found):
    found.append(path)
    for line in path.read_text().splitlines():
        words = line.split()
        if not words or words[0].startswith(("#", "//", "+")):
            continue
        if words[0] in ("-f", "-F"):
            list_files(ROOT / words[1], found)
        else:
            found.append(ROOT / words[0])
    return found


def source_key(instance, module):
    digest = hashlib.sha256()
    digest.update(f"{instance} {module}\n".encode())
    digest.update(Path(__file__).read_bytes())
    for path in list_files(ROOT / FILE_LIST, []):
        if not path.is_file():
            raise Failure(f"{path} is missing")
        digest.update(str(path).encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


# ============================================================================
# Elaboration
# ============================================================================


def elaborate(top, scope, overrides):
    with tempfile.TemporaryDirectory() as folder:
        dump = Path(folder) / "ast.json"
        command = ["slang", "-q", "-f", FILE_LIST, "--top", top]
        command += [f"-G{name}={value}" for name, value in overrides]
        command += ["--ast-json", str(dump), "--ast-json-scope", scope]
        try:
            result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        except OSError as error:
            raise Failure(f"slang does not run: {error}")
        if result.returncode != 0:
            raise Failure(
                f"slang failed on {scope}:\n{result.stdout}{result.stderr}".rstrip()
            )
        text = dump.read_text() if dump.is_file() else ""
    if not text.strip():
        raise Failure(f"{scope} is not an instance of the {top} layout build")
    tree = json.loads(text)
    if tree.get("kind") != "Instance":
        raise Failure(f"{scope} is a {tree.get('kind')}, not a module instance")
    return tree


# A named type carries the address of its symbol in front
def strip_address(type_name):
    return re.sub(r"^\d+ ", "", type_name)


# A type parameter handed down from above is named after the instance that
# declares it (chf_top.axil_req_t), so it is followed up to the real type.
def resolve(type_name):
    while True:
        scope, dot, name = type_name.rpartition(".")
        if not dot or "::" in scope or not (scope == TOP or scope.startswith(TOP + ".")):
            return type_name
        if scope not in SCOPES:
            SCOPES[scope] = elaborate(TOP, scope, [])["body"].get("members", [])
        found = [m for m in SCOPES[scope] if m["name"] == name]
        if not found or found[0]["kind"] not in ("TypeParameter", "TypeAlias"):
            raise Failure(f"type {type_name} cannot be followed to its declaration")
        member = found[0]
        target = member["type"] if member["kind"] == "TypeParameter" else member["target"]
        type_name = strip_address(target)


def port_parameters(tree):
    parameters = {}
    for member in tree["body"].get("members", []):
        if not member.get("isPort"):
            continue
        type_name = strip_address(member["type"])
        if member["kind"] == "TypeParameter":
            parameters[member["name"]] = ("type", resolve(type_name), None)
        elif member["kind"] == "Parameter":
            kind = "named" if type_name != member["type"] else "value"
            parameters[member["name"]] = (kind, resolve(type_name), member.get("value"))
    return parameters


def to_override(name, kind, type_name, value):
    if kind != "value":
        return None
    match = LITERAL.match(value or "")
    if not match:
        raise Failure(f"{name} has no integer value ({value})")
    width = int(match.group(1))
    number = int(match.group(3).replace("_", ""), BASES[match.group(2)])
    if number < 2**31:
        return str(number)
    return f"{width}'h{number:x}"


# ============================================================================
# Parameters
# ============================================================================


def read_parameters(instance, module):
    scope = f"{TOP}.{instance}"
    tree = elaborate(TOP, scope, [])
    found = tree["body"]["name"]
    if found != module:
        raise Failure(f"{scope} is an instance of {found}, not of {module}")
    wanted = port_parameters(tree)

    # Built-in integer types are passed on. Type parameters and values of a
    # package type cannot be set on a flow top, so the module's own default
    # must already equal the instance.
    overrides = []
    for name, (kind, type_name, value) in wanted.items():
        text = to_override(name, kind, type_name, value)
        if text is not None:
            overrides.append((name, text))

    built = port_parameters(elaborate(module, module, overrides))
    for name, setting in wanted.items():
        if built.get(name) == setting:
            continue
        kind, type_name, value = setting
        given = built.get(name, ("", "nothing", "nothing"))
        if kind == "type":
            raise Failure(
                f"type parameter {name} is {type_name} at {scope} but {given[1]} on "
                f"{module} as top, and a flow top cannot take a type parameter"
            )
        if kind == "named":
            raise Failure(
                f"parameter {name} is {value} at {scope} but {given[2]} on {module} as "
                f"top, and a flow top cannot take a value of type {type_name}"
            )
        raise Failure(f"parameter {name} is {value} at {scope} but {given[2]} on {module} as top")
    return " ".join(f"{name} {text}" for name, text in overrides)


def main():
    parser = argparse.ArgumentParser(description="Parameters of a layout module from its instance")
    parser.add_argument("instance", help=f"instance path below {TOP}, as u_box.u_tables")
    parser.add_argument("module", help="module that the instance must be of")
    parser.add_argument("--cache", type=Path, help="file that keeps the result for later steps")
    args = parser.parse_args()

    try:
        key = source_key(args.instance, args.module)
        if args.cache and args.cache.is_file():
            lines = args.cache.read_text().splitlines()
            if len(lines) == 2 and lines[0] == key:
                print(lines[1])
                return 0
        params = read_parameters(args.instance, args.module)
    except Failure as error:
        print(f"layout_params: {args.module} at {args.instance}: {error}", file=sys.stderr)
        return 1

    if args.cache:
        args.cache.parent.mkdir(parents=True, exist_ok=True)
        args.cache.write_text(f"{key}\n{params}\n")
    print(params)
    return 0


if __name__ == "__main__":
    sys.exit(main())
