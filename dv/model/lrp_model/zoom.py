from .process import NUM_CHANNELS


class Tracks:
    def __init__(self):
        self.tracks = [[{"valid": 0, "centre": 0, "miss": 0} for _ in range(2)] for _ in range(NUM_CHANNELS)]

    def auto_windows(self, profile):
        span = 512 << profile.zoom_shift
        upper = max(0, profile.range_end - span)
        table = []
        for channel in range(NUM_CHANNELS):
            row = []
            for track in self.tracks[channel]:
                if track["valid"]:
                    start = min(max(track["centre"] - (256 << profile.zoom_shift), 0), upper)
                    row.append((1, start))
                else:
                    row.append((0, 0))
            table.append(tuple(row))
        return tuple(table)

    def apply(self, snapshot, echoes, windowed, held=0):
        """Applies one completed frame: echoes by channel, windowed flag by channel. A channel in the
        held mask keeps its tracks."""
        by_channel = [[] for _ in range(NUM_CHANNELS)]
        for echo in echoes:
            by_channel[echo.channel].append(echo)
        for channel in range(NUM_CHANNELS):
            if held >> channel & 1:
                continue
            found = by_channel[channel]
            tracks = self.tracks[channel]
            if not windowed[channel]:
                if not found:
                    continue
                for w in range(2):
                    if w < len(found):
                        tracks[w] = {"valid": 1, "centre": found[w].track, "miss": 0}
                    else:
                        tracks[w] = {"valid": 0, "centre": 0, "miss": 0}
                continue
            windows = snapshot.windows[channel]
            for w in range(2):
                if not windows[w][0]:
                    continue
                track = tracks[w]
                inside = [echo for echo in found if echo.window == w]
                if inside:
                    tracks[w] = {"valid": 1, "centre": inside[0].track, "miss": 0}
                elif track["valid"]:
                    track["miss"] += 1
                    if track["miss"] > snapshot.profile.miss_limit:
                        track["valid"] = 0
