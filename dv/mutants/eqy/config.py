#!/usr/bin/env python3
import re
import subprocess
import sys


# PROBE
# slang elaborates the design of one tree with the probe bound into it. The probe prints
# "<label> <instance>.u_probe Name=value ..." for every instance, and the line of the named
# instance becomes one -G override a pair.
def probe(tree, arguments, instance):
    command = ["slang", "--disable-instance-caching", *arguments]
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
    output = result.stdout + result.stderr
    if result.returncode != 0:
        sys.exit(f"probe failed in {tree}:\n{output}")

    pattern = re.compile(r"\$info encountered: \S+ " + re.escape(instance) + r"\.u_probe (.*)$")
    found = [match.group(1) for match in map(pattern.search, output.splitlines()) if match]
    if len(found) != 1:
        sys.exit(f"probe in {tree} printed {len(found)} lines for {instance}:\n{output}")
    pairs = found[0].split()
    if not pairs or not all(re.fullmatch(r"\w+=\d+", pair) for pair in pairs):
        sys.exit(f"probe in {tree} printed an unreadable line for {instance}: {found[0]}")
    return " ".join(f"-G {pair}" for pair in pairs)


# TEMPLATE
# Arguments: gold tree, gate tree, template. The configuration goes to standard output.
def main():
    if len(sys.argv) != 4:
        sys.exit("usage: config.py GOLD GATE TEMPLATE")
    gold, gate, template = sys.argv[1:]
    text = open(template).read()

    probe_line = re.search(r"^# probe (.+)$", text, re.MULTILINE)
    instance_line = re.search(r"^# instance (\S+)$", text, re.MULTILINE)
    if bool(probe_line) != bool(instance_line):
        sys.exit(f"{template} needs both a probe line and an instance line")
    if probe_line:
        arguments = probe_line.group(1).split()
        instance = instance_line.group(1)
        text = text.replace("@GOLD_PARAMS@", probe(gold, arguments, instance))
        text = text.replace("@GATE_PARAMS@", probe(gate, arguments, instance))

    text = text.replace("@GOLD@", gold).replace("@GATE@", gate)
    left = re.search(r"@\w+@", text)
    if left:
        sys.exit(f"{template} leaves {left.group(0)} unset")
    sys.stdout.write(text)


main()
