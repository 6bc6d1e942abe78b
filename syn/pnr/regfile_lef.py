#!/usr/bin/env python3
"""Copies of the platform's register-file abstracts with the pin layer's
obstruction widened over the whole macro, as in the platform's fakeram
abstracts.

The fakeregfile abstracts leave a 0.1 um slot between the signal pins and the
obstruction of the pin layer, with the macro's power pins reaching into it.
The router puts via landings into that slot and leaves several hundred
spacing violations on M4 beside every such macro, where it routes the
fakeram macros, whose obstruction covers the pins, without one. The wider
obstruction only takes room from the router and changes no pin.
"""

import argparse
import re
import sys
from pathlib import Path


def widen(text, source):
    size = re.search(r"^\s*SIZE\s+(\S+)\s+BY\s+(\S+)\s*;", text, re.MULTILINE)
    pin_layers = set(re.findall(r"USE SIGNAL ;\s*(?:SHAPE \w+ ;\s*)?PORT\s*LAYER (\S+) ;", text))
    obstruction = re.search(r"^\s*OBS\b(.*?)^\s*END\b", text, re.MULTILINE | re.DOTALL)
    if not size or len(pin_layers) != 1 or not obstruction:
        raise SystemExit(f"regfile_lef: {source}: no size, one signal pin layer and obstruction")
    layer = pin_layers.pop()
    width, height = size.groups()
    body = obstruction.group(1)
    pattern = rf"(LAYER {re.escape(layer)} ;\s*)RECT [^;]*;"
    if len(re.findall(pattern, body)) != 1:
        raise SystemExit(f"regfile_lef: {source}: no single obstruction on {layer}")
    body = re.sub(pattern, rf"\g<1>RECT 0 0 {width} {height} ;", body)
    return text[: obstruction.start(1)] + body + text[obstruction.end(1) :]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output", type=Path, help="folder of the copies")
    parser.add_argument("lefs", type=Path, nargs="+")
    args = parser.parse_args()

    args.output.mkdir(parents=True, exist_ok=True)
    for lef in args.lefs:
        (args.output / lef.name).write_text(widen(lef.read_text(), lef))
    return 0


if __name__ == "__main__":
    sys.exit(main())
