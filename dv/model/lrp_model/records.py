def point_record(echo, cfg_id):
    return (echo.distance
            | echo.intensity << 20
            | echo.confidence << 36
            | echo.channel << 44
            | echo.rank << 50
            | cfg_id << 52
            | int(echo.saturated) << 60
            | int(echo.clamped) << 61
            | int(echo.windowed) << 62)


def trailer_record(frame_number, cfg_id, point_count, dropped=False, saturated=False, ingress_error=False,
                   profile_b=False, dump=False, dma_error=False, dump_cut=False, ecc_ue=False):
    return ((frame_number & 0xFFFFFFFF)
            | cfg_id << 32
            | point_count << 40
            | int(dropped) << 49
            | int(saturated) << 50
            | int(ingress_error) << 51
            | int(profile_b) << 52
            | int(dump) << 53
            | int(dma_error) << 54
            | int(dump_cut) << 55
            | int(ecc_ue) << 56
            | 1 << 63)


def decode_point(word):
    return {
        "distance": word & 0xFFFFF,
        "intensity": word >> 20 & 0xFFFF,
        "confidence": word >> 36 & 0xFF,
        "channel": word >> 44 & 0x3F,
        "echo": word >> 50 & 3,
        "cfg_id": word >> 52 & 0xFF,
        "saturated": word >> 60 & 1,
        "clamped": word >> 61 & 1,
        "windowed": word >> 62 & 1,
        "trailer": word >> 63 & 1,
    }


def decode_trailer(word):
    return {
        "frame_number": word & 0xFFFFFFFF,
        "cfg_id": word >> 32 & 0xFF,
        "point_count": word >> 40 & 0x1FF,
        "dropped": word >> 49 & 1,
        "saturated": word >> 50 & 1,
        "ingress_error": word >> 51 & 1,
        "profile_b": word >> 52 & 1,
        "dump": word >> 53 & 1,
        "dma_error": word >> 54 & 1,
        "dump_cut": word >> 55 & 1,
        "ecc_ue": word >> 56 & 1,
        "reserved": word >> 57 & 0x3F,
        "trailer": word >> 63 & 1,
    }


def describe(word):
    if word >> 63:
        fields = decode_trailer(word)
    else:
        fields = decode_point(word)
    return " ".join(f"{name}={value}" for name, value in fields.items())
