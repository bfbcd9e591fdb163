DROP = "drop"


def read_marker_line(fields, entry):
    """A D line drops the shot's own start marker, a P line moves it to trigger + offset."""
    entry["marker"] = DROP if fields[0] == "D" else int(fields[1])


def marker_lines(entry):
    placement = entry.get("marker")
    if placement is None:
        return []
    return ["D"] if placement == DROP else [f"P {placement}"]


def own_marker_cycle(entry, trigger, marker_delay):
    """Cycle of the shot's own marker, or None when the case drops it."""
    placement = entry.get("marker") if entry else None
    if placement == DROP:
        return None
    if placement is None:
        return trigger + 1 + marker_delay
    return trigger + placement
