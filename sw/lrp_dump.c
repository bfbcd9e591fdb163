#include "lrp_dump.h"

#define BEAT_BITS    128u
#define HEADER_BEATS 4u
#define GROUP_BINS   16u
#define GROUPS       (LRP_DUMP_BINS / GROUP_BINS)
#define WIDTH_BITS   5u
#define MAX_WIDTH    16u

/* BIT READER */
struct bit_reader {
  const uint8_t *data;
  uint32_t limit;     /* bits in the slot */
  uint32_t position;
};

/* Reads up to 16 bits, least significant first; the caller checks the limit. */
static uint32_t take_bits(struct bit_reader *reader, uint32_t count)
{
  uint32_t byte = reader->position >> 3;
  uint32_t shift = reader->position & 7u;
  uint32_t last = (reader->position + count + 7u) >> 3;
  uint32_t window = 0;
  uint32_t n;

  for (n = 0; byte + n < last; n++)
    window |= (uint32_t)reader->data[byte + n] << (8u * n);
  reader->position += count;
  return (window >> shift) & ((1u << count) - 1u);
}

static int fits(const struct bit_reader *reader, uint32_t count)
{
  return reader->position + count <= reader->limit;
}

static uint16_t load16(const uint8_t *bytes)
{
  return (uint16_t)(bytes[0] | bytes[1] << 8);
}

static uint32_t load32(const uint8_t *bytes)
{
  return (uint32_t)bytes[0] | (uint32_t)bytes[1] << 8 | (uint32_t)bytes[2] << 16 |
         (uint32_t)bytes[3] << 24;
}

/* HEADER */
static int read_header(const uint8_t *data, uint32_t beats, struct lrp_dump_header *header)
{
  const uint8_t *beat0 = data;
  uint32_t n;

  if (beats < 1u)
    return LRP_DUMP_TRUNCATED;
  header->version = beat0[0];
  if (header->version != LRP_DUMP_VERSION)
    return LRP_DUMP_BAD_VERSION;
  header->cfg_id = beat0[1];
  header->frame_number = load32(beat0 + 2);
  header->profile_b = beat0[6] & 1u;
  header->zoom = beat0[6] >> 1 & 1u;
  header->adapt = beat0[6] >> 2 & 3u;
  header->spatial = beat0[6] >> 4 & 1u;
  header->pileup = beat0[6] >> 5 & 1u;
  header->fine_pileup = beat0[6] >> 6 & 1u;
  header->bin_shift = beat0[7] & 7u;
  header->zoom_shift = beat0[7] >> 4 & 3u;
  header->channels = load16(beat0 + 8);
  header->bins = load16(beat0 + 10);
  header->shots = load16(beat0 + 12);
  if (header->channels != LRP_DUMP_CHANNELS || header->bins != LRP_DUMP_BINS ||
      (beat0[6] & 0x80u) != 0 || (beat0[7] & 0xC8u) != 0 || beat0[14] != 0 || beat0[15] != 0)
    return LRP_DUMP_BAD_HEADER;

  if (beats < HEADER_BEATS)
    return LRP_DUMP_TRUNCATED;
  for (n = 0; n < LRP_DUMP_SHIFTS; n++)
    header->fired[n] = load16(data + LRP_DUMP_BEAT_BYTES + 2u * n);
  for (n = 0; n < LRP_DUMP_CHANNELS; n++) {
    uint8_t nibble = (uint8_t)(data[2u * LRP_DUMP_BEAT_BYTES + n / 2u] >> (4u * (n & 1u)) & 0xFu);
    if (nibble & 8u)
      return LRP_DUMP_BAD_HEADER;
    header->shifts[n] = nibble;
  }
  return LRP_DUMP_OK;
}

/* CHANNEL BLOCKS */
/* Walks one block; counts may be NULL to skip the channel. */
static int read_block(struct bit_reader *reader, uint16_t *counts)
{
  uint32_t group;
  uint32_t padding;

  for (group = 0; group < GROUPS; group++) {
    uint16_t *slot = counts != NULL ? counts + GROUP_BINS * group : NULL;
    uint32_t width;
    uint32_t merged = 0;
    uint32_t bin;

    if (!fits(reader, WIDTH_BITS))
      return LRP_DUMP_TRUNCATED;
    width = take_bits(reader, WIDTH_BITS);
    if (width > MAX_WIDTH)
      return LRP_DUMP_BAD_WIDTH;
    if (width == 0) {
      for (bin = 0; slot != NULL && bin < GROUP_BINS; bin++)
        slot[bin] = 0;
      continue;
    }
    if (!fits(reader, GROUP_BINS * width))
      return LRP_DUMP_TRUNCATED;
    for (bin = 0; bin < GROUP_BINS; bin++) {
      uint32_t count = take_bits(reader, width);
      if (slot != NULL)
        slot[bin] = (uint16_t)count;
      merged |= count;
    }
    /* the packer always writes the least width, so any other width is not its output */
    if ((merged >> (width - 1u)) == 0)
      return LRP_DUMP_BAD_WIDTH;
  }

  padding = (BEAT_BITS - reader->position % BEAT_BITS) % BEAT_BITS;
  while (padding > 0) {
    uint32_t chunk = padding < MAX_WIDTH ? padding : MAX_WIDTH;
    if (take_bits(reader, chunk) != 0)
      return LRP_DUMP_BAD_PADDING;
    padding -= chunk;
  }
  return LRP_DUMP_OK;
}

/* DECODER */
/* Walks the whole frame, storing every channel (all_bins) or one (wanted, one_bin) */
static int walk(const uint8_t *data, size_t size, struct lrp_dump_header *header,
                uint16_t (*all_bins)[LRP_DUMP_BINS], unsigned wanted, uint16_t *one_bin)
{
  /* a slot longer than any frame is read only as far as the longest frame */
  uint32_t beats = size / LRP_DUMP_BEAT_BYTES > LRP_DUMP_MAX_BEATS
                       ? LRP_DUMP_MAX_BEATS
                       : (uint32_t)(size / LRP_DUMP_BEAT_BYTES);
  struct bit_reader reader;
  const uint8_t *trailer;
  uint32_t walked;
  uint32_t channel;
  uint32_t n;
  int status;

  status = read_header(data, beats, header);
  if (status != LRP_DUMP_OK)
    return status;

  reader.data = data;
  reader.limit = beats * BEAT_BITS;
  reader.position = HEADER_BEATS * BEAT_BITS;
  for (channel = 0; channel < LRP_DUMP_CHANNELS; channel++) {
    uint16_t *counts = all_bins != NULL ? all_bins[channel] : (channel == wanted ? one_bin : NULL);
    status = read_block(&reader, counts);
    if (status != LRP_DUMP_OK)
      return status;
  }

  walked = reader.position / BEAT_BITS + 1u;
  if (walked > beats)
    return LRP_DUMP_TRUNCATED;
  trailer = data + (size_t)(walked - 1u) * LRP_DUMP_BEAT_BYTES;
  if (trailer[0] != header->version || trailer[1] != header->cfg_id ||
      load32(trailer + 2) != header->frame_number)
    return LRP_DUMP_STALE_TRAILER;
  for (n = 8; n < LRP_DUMP_BEAT_BYTES; n++)
    if (trailer[n] != 0)
      return LRP_DUMP_STALE_TRAILER;
  header->length = load16(trailer + 6);
  if (header->length != walked)
    return LRP_DUMP_LENGTH_MISMATCH;
  return LRP_DUMP_OK;
}

int lrp_dump_decode(const uint8_t *data, size_t size, struct lrp_dump_header *header,
                    uint16_t bins[LRP_DUMP_CHANNELS][LRP_DUMP_BINS])
{
  return walk(data, size, header, bins, 0, NULL);
}

int lrp_dump_decode_channel(const uint8_t *data, size_t size, unsigned channel,
                            struct lrp_dump_header *header, uint16_t bins[LRP_DUMP_BINS])
{
  if (channel >= LRP_DUMP_CHANNELS)
    return LRP_DUMP_BAD_HEADER;
  return walk(data, size, header, NULL, channel, bins);
}

const char *lrp_dump_status_name(int status)
{
  switch (status) {
  case LRP_DUMP_OK:
    return "ok";
  case LRP_DUMP_TRUNCATED:
    return "truncated";
  case LRP_DUMP_BAD_VERSION:
    return "bad version";
  case LRP_DUMP_BAD_HEADER:
    return "bad header";
  case LRP_DUMP_BAD_WIDTH:
    return "bad width";
  case LRP_DUMP_BAD_PADDING:
    return "padding set";
  case LRP_DUMP_STALE_TRAILER:
    return "stale trailer";
  case LRP_DUMP_LENGTH_MISMATCH:
    return "length mismatch";
  default:
    return "unknown";
  }
}
