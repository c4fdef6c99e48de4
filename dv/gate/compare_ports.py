#!/usr/bin/env python3
"""Check that a hand-written copy of a module's port list matches the module."""

import argparse
import json
import subprocess
import sys


def width(port_type):
    kind = port_type["kind"]
    if kind == "ScalarType":
        return 1
    if kind == "PackedArrayType":
        left, right = (int(bound) for bound in port_type["range"].strip("[]").split(":"))
        return (abs(left - right) + 1) * width(port_type["elementType"])
    # Other kinds are not expected on these ports, so we stop rather than guess
    raise ValueError(f"no width rule for port type {kind}")


def ports(slang, packages, source, top):
    """Name to direction and width of each port of top, from slang's AST at default parameters."""
    # Instances below the top are left unknown, so that only its own body
    # is elaborated and dumped
    command = [slang, "-q", "--ignore-unknown-modules", "--top", top, "--ast-json", "-",
               "--ast-json-scope", top, "--ast-json-detailed-types", *packages, source]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"compare_ports: slang failed on {source}\n{result.stderr}")
    tree = json.loads(result.stdout)
    found = {}
    for member in tree["body"]["members"]:
        if member.get("kind") == "Port":
            try:
                found[member["name"]] = (member["direction"], width(member["type"]))
            except (KeyError, ValueError) as error:
                sys.exit(f"compare_ports: port {member.get('name')} of {source}: {error}")
    if not found:
        sys.exit(f"compare_ports: no ports of {top} in {source}")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--slang", default="slang")
    parser.add_argument("--package", action="append", default=[])
    parser.add_argument("--top", required=True)
    parser.add_argument("reference")
    parser.add_argument("copy")
    args = parser.parse_args()

    reference = ports(args.slang, args.package, args.reference, args.top)
    copy = ports(args.slang, args.package, args.copy, args.top)
    faults = []
    for name in sorted(reference.keys() | copy.keys()):
        if name not in copy:
            faults.append(f"{name} is missing from {args.copy}")
        elif name not in reference:
            faults.append(f"{name} is not a port of {args.reference}")
        elif reference[name] != copy[name]:
            faults.append(f"{name}: {copy[name][0]} {copy[name][1]} bits in {args.copy}, "
                          f"{reference[name][0]} {reference[name][1]} bits in {args.reference}")
    for fault in faults:
        print(f"compare_ports: {fault}", file=sys.stderr)
    if faults:
        sys.exit(1)
    print(f"compare_ports: {len(reference)} ports of {args.top} match")


if __name__ == "__main__":
    main()
