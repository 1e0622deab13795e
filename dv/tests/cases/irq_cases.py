"""Interrupt clear cases"""

import re

SMALL = (96, 64)

# Generator cases: name, picture size, frames, source, registers, forced IDR pictures
CASES = [
    ('irq_pan_96x64', SMALL, 4, ('pan', 61, (3, 1)),
     {'QP_I': 28, 'QP_P': 26, 'SLICE_ROWS': 1}, []),
]

# Top-level runs. In each window one cause alone is unmasked and written one to in every other
# cycle, and the testbench matches its o_irq pulses to the events it counts elsewhere. Every case
# runs twice, with its clears on even cycles and then on odd ones, and a single event meets a clear
# in one of the two runs whatever its cycle, because the clears change nothing but o_irq.
# The software saves no reconstruction while a window is open, so the windows after frame 0 are
# spread out to let it save each one before its buffer is written again.
TOP_CASES = [
    {"name": "irq_pan_96x64", "test": "irq_meet_frame_ring_config", "frames": 4,
     "ring_size": 0x10000, "bad_desc": True, "causes": ["CONFIG_ERROR"],
     "plusargs": ["+ring_near_full=16"],
     "meet": [{"frame": 1, "cause": "ROW_DONE", "cycles": 20000, "repeat": 1},
              {"frame": 2, "cause": "RING_NEAR_FULL", "cycles": 5000, "repeat": 4},
              {"frame": 2, "cause": "FRAME_DONE", "cycles": 30000, "repeat": 1},
              {"frame": 3, "cause": "CONFIG_ERROR", "cycles": 20000, "repeat": 1}]},
    {"name": "irq_pan_96x64", "test": "irq_meet_bus_error", "frames": 3,
     "fault": {"kind": "source", "frame": 1, "row": 2, "resp": 2},
     "causes": ["BUS_ERROR"], "info": {"client": 2, "kind": 1},
     "meet": [{"frame": 1, "cause": "BUS_ERROR", "cycles": 30000, "repeat": 1}]},
    {"name": "irq_pan_96x64", "test": "irq_meet_deadline_miss", "frames": 3,
     "fault": {"kind": "late", "frame": 1, "row": 2, "cycles": 3200},
     "causes": ["DEADLINE_MISS"], "info": {"client": 2, "kind": 3},
     "meet": [{"frame": 1, "cause": "DEADLINE_MISS", "cycles": 30000, "repeat": 1}]},
    {"name": "irq_pan_96x64", "test": "irq_meet_frame_abandoned", "frames": 3,
     "fault": {"kind": "bitstream", "frame": 1, "resp": 3},
     "causes": ["BUS_ERROR", "FRAME_ABANDONED"],
     "meet": [{"frame": 1, "cause": "FRAME_ABANDONED", "cycles": 30000, "repeat": 1}]},
]


# Parity of the clear cycles in the two runs of a case
PHASES = ("even", "odd")


def meet_lines(case, causes, phase):
    """Lines of the testbench's clear-window list: frame, cause bit, cycles, windows, phase"""
    return ["%d %d %d %d %d\n" % (entry["frame"], causes.index(entry["cause"]), entry["cycles"],
                                  entry["repeat"], phase)
            for entry in case.get("meet", [])]


# The testbench cannot count these events on its own. A late read holds back the reads queued
# behind it, and each of them can miss its deadline as well.
UNCOUNTED = ("DEADLINE_MISS",)


def meet_summary(log_text):
    """Events, o_irq pulses and events in the cycle of a clear per cause, and the first o_irq
    rise of every window, from the testbench's log"""
    summary = {}
    rises = {}
    for line in log_text.splitlines():
        parts = line.replace(",", "").replace(":", "").split()
        if len(parts) >= 11 and parts[:3] == ["tb", "meet", "cause"]:
            summary[int(parts[3])] = (int(parts[4]), int(parts[6]), int(parts[9]))
        found = re.search(r"cause (\d+) clear window (\d+).* first o_irq rise at cycle (\d+)", line)
        if found:
            rises[(int(found.group(1)), int(found.group(2)))] = int(found.group(3))
    return summary, rises


def meet_problems(case, log_text, causes):
    """Causes of a case whose windows saw no event or a different number of o_irq pulses, from
    the testbench's summary lines of one run"""
    problems = []
    summary, _ = meet_summary(log_text)
    for name in sorted({entry["cause"] for entry in case.get("meet", [])}):
        found = summary.get(causes.index(name))
        if found is None:
            problems.append(f"{name}: no clear-window summary in the log")
            continue
        events, pulses, _ = found
        if name in UNCOUNTED:
            if pulses == 0:
                problems.append(f"{name}: no o_irq pulse in its clear windows")
        elif events == 0:
            problems.append(f"{name}: no event in its clear windows")
        elif pulses != events:
            problems.append(f"{name}: {pulses} o_irq pulses for {events} events")
    return problems, summary


def pair_problems(case, logs, causes):
    """Causes with no event in the cycle of a clear in either run, and windows whose first o_irq
    rise moved between the runs, from the logs of the even and the odd run"""
    problems = []
    runs = [meet_summary(text) for text in logs]

    # Expect the events in the same cycles, so that the two runs cover both parities
    for key in sorted(set(runs[0][1]) | set(runs[1][1])):
        first = [rises.get(key) for _, rises in runs]
        if first[0] != first[1]:
            problems.append(f"{causes[key[0]]} window {key[1]}: first o_irq rise at cycle "
                            f"{first[0]} with even clears and {first[1]} with odd clears")

    # Require an event in the cycle of a clear in one of the runs
    for name in sorted({entry["cause"] for entry in case.get("meet", [])}):
        met = [summary.get(causes.index(name), (0, 0, 0))[2] for summary, _ in runs]
        if sum(met) == 0:
            problems.append(f"{name}: no event fell in the cycle of a clear at either parity")
    return problems
