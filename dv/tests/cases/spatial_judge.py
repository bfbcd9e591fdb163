import json
import os
import sys

from lrp_model.gen import load_definition
from lrp_model.records import decode_point, decode_trailer

FALSE_ECHO_TICKS = 32


class Frame:
    def __init__(self, words, last_cycle):
        trailer = decode_trailer(words[-1])
        self.number = trailer["frame_number"]
        self.cfg_id = trailer["cfg_id"]
        self.profile_b = trailer["profile_b"]
        self.words = words[:-1]
        self.points = [decode_point(word) for word in self.words]
        self.last_cycle = last_cycle


def read_frames(case_dir):
    frames = []
    words = []
    with open(os.path.join(case_dir, "obs", "records.txt")) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            words.append(int(fields[1], 16))
            if len(fields) > 2 and fields[2] == "L":
                frames.append(Frame(words, int(fields[0])))
                words = []
    return frames


class Verdict:
    def __init__(self, name):
        self.name = name
        self.lines = []
        self.failures = []

    def target(self, name, value, limit, ok):
        self.lines.append(f"TARGET {name} {value} {limit} {'ok' if ok else 'MISS'}")
        if not ok:
            self.failures.append(f"target {name} missed: {value} against {limit}")

    def expect(self, condition, message):
        if not condition:
            self.failures.append(message)
        return condition

    def info(self, text):
        self.lines.append(f"INFO {text}")


def false_echoes(frames, case, verdict):
    """Points away from every return of their channel and its neighbours, per channel frame and label.
    Zero offsets are assumed, so a distance is a delay in 1/64 tick."""
    returns = {int(channel): row for channel, row in case.get("zoom_targets", {}).items()}
    labels = case.get("scene_labels", {})
    tallies = {}
    for frame in frames:
        label = labels.get(str(frame.number), "all_frames")
        tally = tallies.setdefault(label, [0, 0])
        tally[0] += 64
        for point in frame.points:
            delays = returns.get(point["channel"], [])
            if all(abs(point["distance"] / 64 - delay) > FALSE_ECHO_TICKS for delay in delays):
                tally[1] += 1
    for label, (channel_frames, count) in sorted(tallies.items()):
        verdict.info(f"false_echoes {label} per_channel_frame {count / max(1, channel_frames):.4f} total {count} "
                     f"channel_frames {channel_frames}")


def main(argv):
    if len(argv) != 2:
        print("usage: spatial_judge.py <case_dir>")
        return 2
    case_dir = argv[1].rstrip("/")
    with open(os.path.join(case_dir, "case.json")) as handle:
        case = json.load(handle)
    verdict = Verdict(case["name"])
    try:
        frames = read_frames(case_dir)
        verdict.expect(bool(frames), "no frame on the point stream")
        if "false_echoes" in case.get("targets", []):
            false_echoes(frames, case, verdict)
        module = load_definition(case["name"])
        if hasattr(module, "judge"):
            module.judge(frames, case, verdict)
    except (OSError, ValueError, KeyError, IndexError) as error:
        print(f"FAIL {verdict.name}: cannot judge: {type(error).__name__}: {error}")
        return 1
    for line in verdict.lines:
        print(line)
    if verdict.failures:
        for failure in verdict.failures[:40]:
            print(f"FAIL {verdict.name}: {failure}")
        return 1
    print(f"PASS {verdict.name} judged {len(frames)} frames")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
