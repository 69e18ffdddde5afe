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


def main():
    parser = argparse.ArgumentParser(
        description="Print the module and parameters that slv_top gives one unit instance, "
                    "as the layout flow's VERILOG_TOP_PARAMS list")
    parser.add_argument("build", help="build file list under rtl/, such as reduced")
    parser.add_argument("instance", help="instance path under slv_top, such as g_pipe[0].u_trk")
    args = parser.parse_args()

    # Elaborate the build and dump the instance alone
    with tempfile.TemporaryDirectory() as folder:
        dump = os.path.join(folder, "ast.json")
        command = ["slang", "-q", "--top", "slv_top", "-f", f"rtl/{args.build}.f",
                   "dv/stubs/asap7_macro_stubs.sv", "-DSYNTHESIS", "-DSLV_ASAP7_MACROS",
                   "--compat=vcs", "--ast-json", dump, "--ast-json-scope",
                   f"slv_top.{args.instance}"]
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0 or not os.path.exists(dump):
            sys.exit(f"unit_params: slang failed on {args.build}: {result.stdout}{result.stderr}")
        with open(dump) as file:
            text = file.read()
    instance = json.loads(text) if text.strip() else {}

    if instance.get("kind") != "Instance":
        sys.exit(f"unit_params: slv_top.{args.instance} is not an instance in {args.build}")
    # slang writes a reference in place of a body that repeats an earlier instance's
    if not isinstance(instance.get("body"), dict):
        sys.exit(f"unit_params: slang gave no body for {args.instance}, which repeats an earlier "
                 f"instance; name the first instance")
    # Keep the parameter ports, which are whole numbers in every unit
    words = []
    for member in instance["body"]["members"]:
        if member.get("kind") != "Parameter" or not member.get("isPort"):
            continue
        match = re.fullmatch(r"(?:\d+'s?d)?(\d+)", member.get("value", ""))
        if not match:
            sys.exit(f"unit_params: parameter {member['name']} of {args.instance} "
                     f"has a value that is not a whole number: {member.get('value')}")
        words += [member["name"], match.group(1)]
    if not words:
        sys.exit(f"unit_params: no parameters found for {args.instance}")
    print(instance["body"]["name"], " ".join(words))


if __name__ == "__main__":
    main()
