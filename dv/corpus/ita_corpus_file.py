"""The file side of the scapy corpus generators (gen_corpus.py, gen_edit_corpus.py): frame
bytes as hex lines, and the command line that writes a corpus file or checks a committed one
against the generator's output (the test suite's corpus checks)."""

import argparse


def hex_lines(data):
    """Frame bytes as lines of 32 hex bytes."""
    return [" ".join("%02x" % x for x in data[pos:pos + 32]) for pos in range(0, len(data), 32)]


def main(doc, script, default_out, generator, check_name, marker, noun):
    """Writes the corpus (--out, default default_out) or, with --check [FILE], fails (returns 1)
    unless FILE is the generator's output. generator(command) returns the text, whose records
    each start a line with marker; noun names them in the messages."""
    parser = argparse.ArgumentParser(description=doc.split("\n", maxsplit=1)[0])
    parser.add_argument("--out", default=default_out)
    parser.add_argument("--check", nargs="?", const=default_out, default=None)
    args = parser.parse_args()
    text = generator("python3 %s --out %s" % (script, default_out))
    count = text.count("\n%s " % marker)
    if args.check is not None:
        try:
            with open(args.check, encoding="ascii") as handle:
                committed = handle.read()
        except OSError as err:
            print("FAIL %s: %s" % (check_name, err))
            return 1
        if committed != text:
            print("FAIL %s: %s differs from the generator's output" % (check_name, args.check))
            return 1
        print("%s matches the generator's output (%d %s)" % (args.check, count, noun))
        print("PASS %s" % check_name)
        return 0
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(text)
    print("wrote %s (%d %s)" % (args.out, count, noun))
    return 0
