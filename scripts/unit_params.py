#!/usr/bin/env python3
# Parameters of a unit instance
import argparse
import json
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def elaborate(build, scope):
    with tempfile.TemporaryDirectory() as folder:
        dump = os.path.join(folder, "ast.json")
        command = ["slang", "-q", "--top", "slv_top", "-f", f"rtl/{build}.f",
                   "dv/stubs/asap7_macro_stubs.sv", "-DSYNTHESIS", "-DSLV_ASAP7_MACROS",
                   "--compat=vcs", "--ast-json", dump, "--ast-json-scope", scope]
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0 or not os.path.exists(dump):
            sys.exit(f"unit_params: slang failed on {build}: {result.stdout}{result.stderr}")
        with open(dump) as file:
            text = file.read()
    return json.loads(text) if text.strip() else {}


# Keep the parameter ports, which are whole numbers in every unit
def parameters(body, name):
    words = []
    for member in body["members"]:
        if member.get("kind") != "Parameter" or not member.get("isPort"):
            continue
        match = re.fullmatch(r"(?:\d+'s?d)?(\d+)", member.get("value", ""))
        if not match:
            sys.exit(f"unit_params: parameter {member['name']} of {name} "
                     f"has a value that is not a whole number: {member.get('value')}")
        words += [member["name"], match.group(1)]
    return words


# List the instances under a scope, through its generate blocks
# An instance whose parameters match an earlier one points at that one's body by address.
def instances(members, prefix, bodies):
    for member in members:
        kind = member.get("kind")
        if kind == "Instance":
            body = member["body"]
            if isinstance(body, dict):
                bodies[str(body.get("addr"))] = body
            else:
                body = bodies.get(body.split()[0])
            yield prefix + member["name"], body
        elif kind == "GenerateBlockArray":
            for block in member.get("members", []):
                yield from instances(block.get("members", []),
                                     f"{prefix}{member['name']}[{block.get('constructIndex')}].", bodies)
        elif kind == "GenerateBlock" and not member.get("isUninstantiated"):
            yield from instances(member.get("members", []), f"{prefix}{member.get('name')}.", bodies)


def check_units(build, units, top_cells):
    top = elaborate(build, "slv_top")
    found = list(instances(top.get("body", {}).get("members", []), "", {}))
    if not found:
        sys.exit(f"unit_params: no instances found under slv_top in {build}")
    listed = dict(pair.split("=", 1) for pair in units.split())
    paths = {path: body for path, body in found}
    failed = False

    # Check that each unit names an instance of its own module
    for unit, path in listed.items():
        body = paths.get(path)
        if body is None or body.get("name") != unit:
            print(f"unit_params: FAILED, {unit} names {path}, which is not an instance of {unit}")
            failed = True
            listed[unit] = None

    # Check that every instance belongs to a unit, and name those laid out through another
    for path, body in found:
        module = body.get("name") if body else None
        if module in top_cells:
            continue
        if module not in listed:
            print(f"unit_params: FAILED, {path} ({module}) is in no unit's layout")
            failed = True
            continue
        first = listed[module]
        if first is None or path == first:
            continue
        own = parameters(body, path)
        laid_out = parameters(paths[first], first)
        if own == laid_out:
            print(f"unit_params: {path} is laid out as {first}, with the same parameters")
        else:
            changes = [f"{name} {value} (laid out with {other})"
                       for name, value, other in zip(own[::2], own[1::2], laid_out[1::2]) if value != other]
            print(f"unit_params: {path} is laid out only as {first}, and differs in "
                  + ", ".join(changes or ["its parameter list"]))
    if failed:
        sys.exit(1)
    print(f"unit_params: every instance under slv_top in {build} belongs to one of {len(listed)} units, "
          f"apart from {', '.join(top_cells) or 'none'}")


def main():
    parser = argparse.ArgumentParser(
        description="Print the module and parameters that slv_top gives one unit instance, "
                    "as the layout flow's VERILOG_TOP_PARAMS list")
    parser.add_argument("build", help="build file list under rtl/, such as reduced")
    parser.add_argument("instance", nargs="?", help="instance path under slv_top, such as g_pipe[0].u_trk")
    parser.add_argument("--units", help="check a unit=instance list against every instance under slv_top")
    parser.add_argument("--top-cells", default="", help="modules of the top's own cells, which no unit holds")
    args = parser.parse_args()
    if args.units is not None:
        check_units(args.build, args.units, args.top_cells.split())
        return
    if not args.instance:
        parser.error("give an instance or --units")

    # Elaborate the build and dump the instance alone
    instance = elaborate(args.build, f"slv_top.{args.instance}")
    if instance.get("kind") != "Instance":
        sys.exit(f"unit_params: slv_top.{args.instance} is not an instance in {args.build}")
    if not isinstance(instance.get("body"), dict):
        sys.exit(f"unit_params: slv_top.{args.instance} shares the body of an earlier instance "
                 f"with the same parameters, so name that one")
    words = parameters(instance["body"], args.instance)
    if not words:
        sys.exit(f"unit_params: no parameters found for {args.instance}")
    print(instance["body"]["name"], " ".join(words))


if __name__ == "__main__":
    main()
