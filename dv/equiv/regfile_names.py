#!/usr/bin/env python3
"""Rename the words of a banked register file to the names of a flat one."""
import argparse

parser = argparse.ArgumentParser()
parser.add_argument("--banks", type=int, required=True)
parser.add_argument("--words", type=int, required=True)
parser.add_argument("--old", required=True, help="bank word name with {bank} and {word}")
parser.add_argument("--new", required=True, help="flat word name with {index}")
parser.add_argument("--out", required=True)
args = parser.parse_args()

# Write one rename a word, bank by bank
with open(args.out, "w") as script:
    for bank in range(args.banks):
        for word in range(args.words):
            old = args.old.format(bank=bank, word=word)
            new = args.new.format(index=bank * args.words + word)
            script.write(f"rename {old} {new}\n")
print(f"regfile_names: {args.banks * args.words} words renamed in {args.out}")
