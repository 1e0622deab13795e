"""Interrupt clear cases"""

SMALL = (96, 64)

# Generator cases: name, picture size, frames, source, registers, forced IDR pictures
CASES = [
    ('irq_pan_96x64', SMALL, 4, ('pan', 61, (3, 1)),
     {'QP_I': 28, 'QP_P': 26, 'SLICE_ROWS': 1}, []),
]

# Top-level runs. In each window one cause alone is unmasked and written one to in every other
# cycle, and the testbench matches its o_irq pulses to the events it counts elsewhere. The phase
# puts the clears on even or odd cycles of the run, so that a cause with a single event meets one.
# The software saves no reconstruction while a window is open, so the windows after frame 0 are
# spread out to let it save each one before its buffer is written again.
TOP_CASES = [
    {"name": "irq_pan_96x64", "test": "irq_meet_frame_ring_config", "frames": 4,
     "ring_size": 0x10000, "bad_desc": True, "causes": ["CONFIG_ERROR"],
     "plusargs": ["+ring_near_full=16"],
     "meet": [{"frame": 1, "cause": "ROW_DONE", "cycles": 20000, "repeat": 1, "phase": 0},
              {"frame": 2, "cause": "RING_NEAR_FULL", "cycles": 5000, "repeat": 4, "phase": 0},
              {"frame": 2, "cause": "FRAME_DONE", "cycles": 30000, "repeat": 1, "phase": 0},
              {"frame": 3, "cause": "CONFIG_ERROR", "cycles": 20000, "repeat": 1, "phase": 1}]},
    {"name": "irq_pan_96x64", "test": "irq_meet_bus_error", "frames": 3,
     "fault": {"kind": "source", "frame": 1, "row": 2, "resp": 2},
     "causes": ["BUS_ERROR"], "info": {"client": 2, "kind": 1},
     "meet": [{"frame": 1, "cause": "BUS_ERROR", "cycles": 30000, "repeat": 1, "phase": 0}]},
    {"name": "irq_pan_96x64", "test": "irq_meet_deadline_miss", "frames": 3,
     "fault": {"kind": "late", "frame": 1, "row": 2, "cycles": 3200},
     "causes": ["DEADLINE_MISS"], "info": {"client": 2, "kind": 3},
     "meet": [{"frame": 1, "cause": "DEADLINE_MISS", "cycles": 30000, "repeat": 1, "phase": 0}]},
    {"name": "irq_pan_96x64", "test": "irq_meet_frame_abandoned", "frames": 3,
     "fault": {"kind": "bitstream", "frame": 1, "resp": 3},
     "causes": ["BUS_ERROR", "FRAME_ABANDONED"],
     "meet": [{"frame": 1, "cause": "FRAME_ABANDONED", "cycles": 30000, "repeat": 1,
               "phase": 0}]},
]


def meet_lines(case, causes):
    """Lines of the testbench's clear-window list: frame, cause bit, cycles, windows, phase"""
    return ["%d %d %d %d %d\n" % (entry["frame"], causes.index(entry["cause"]), entry["cycles"],
                                  entry["repeat"], entry["phase"])
            for entry in case.get("meet", [])]


# The testbench cannot count these events on its own. A late read holds back the reads queued
# behind it, and each of them can miss its deadline as well.
UNCOUNTED = ("DEADLINE_MISS",)


def meet_problems(case, log_text, causes):
    """Causes of a case whose windows saw no event, no event in the cycle of a clear, or a
    different number of o_irq pulses, from the testbench's summary lines"""
    problems = []
    summary = {}
    for line in log_text.splitlines():
        parts = line.replace(",", "").replace(":", "").split()
        if len(parts) >= 11 and parts[:3] == ["tb", "meet", "cause"]:
            summary[int(parts[3])] = (int(parts[4]), int(parts[6]), int(parts[9]))
    for name in sorted({entry["cause"] for entry in case.get("meet", [])}):
        found = summary.get(causes.index(name))
        if found is None:
            problems.append(f"{name}: no clear-window summary in the log")
            continue
        events, pulses, met = found
        if name in UNCOUNTED:
            if pulses == 0:
                problems.append(f"{name}: no o_irq pulse in its clear windows")
        elif events == 0:
            problems.append(f"{name}: no event in its clear windows")
        elif pulses != events:
            problems.append(f"{name}: {pulses} o_irq pulses for {events} events")
        if met == 0:
            problems.append(f"{name}: no event fell in the cycle of a clear")
    return problems, summary
