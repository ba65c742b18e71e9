import os
import re

import numpy as np
from cocotb.handle import Deposit

CELL = re.compile(r"^\s*(DFF\w+)\s+(\\\S+\s|\w+)\s*\(")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
PORT_BIT = re.compile(r"^(\w+)\[(\d+)\]$")


def unreset_flops(path):
    """Output nets of the flops that have neither an asynchronous reset nor a set."""
    nets = []
    cell = None
    pins = {}
    with open(path) as netlist:
        for line in netlist:
            if cell is None:
                found = CELL.match(line)
                if found:
                    cell = found.group(1)
                    pins = {}
                continue
            if line.strip() == ");":
                if "RESETN" not in pins and "SETN" not in pins:
                    nets.append(pins.get("Q") or pins["QN"])
                cell = None
                continue
            found = PIN.match(line)
            if found:
                pins[found.group(1)] = found.group(2).strip()
    return nets


def randomize_unreset_flops(dut, seed):
    """Deposit random values on every flop without reset, as a 2-state simulator starts.

    Some datapath muxes of the netlist combine a flop with its own inverse, so Icarus
    would carry an unknown there that the logic masks in silicon.
    """
    # one pass over the nets, because a lookup by name scans them all
    handles = {handle._name: handle for handle in dut.engine.dut.u_netlist}
    nets = unreset_flops(os.environ["GATE_NETLIST"])
    values = np.random.default_rng(seed).integers(0, 2, len(nets))
    for net, value in zip(nets, values):
        port_bit = PORT_BIT.match(net)
        if port_bit:
            handle = handles[port_bit.group(1)][int(port_bit.group(2))]
        else:
            handle = handles[net.lstrip("\\")]
        handle.value = Deposit(int(value))
    return len(nets)
