#ifndef LRP_DUMP_H
#define LRP_DUMP_H

#include <stddef.h>
#include <stdint.h>

#define LRP_DUMP_VERSION      1u
#define LRP_DUMP_CHANNELS     64u
#define LRP_DUMP_BINS         1024u
#define LRP_DUMP_SHIFTS       8u
#define LRP_DUMP_BEAT_BYTES   16u
#define LRP_DUMP_MIN_BEATS    197u
#define LRP_DUMP_MAX_BEATS    8389u
#define LRP_DUMP_RAW_BEATS    8192u
/* Elements a slot needs so that no packed frame is ever cut */
#define LRP_DUMP_SLOT_ELEMENTS (LRP_DUMP_MAX_BEATS * 8u)

/* Decoder results, each one of the checks of the specification */
enum lrp_dump_status {
  LRP_DUMP_OK = 0,
  LRP_DUMP_TRUNCATED = 1,       /* OVERRUN: a field lies past the slot's last beat */
  LRP_DUMP_BAD_VERSION = 2,     /* HEADER: format version is not 1 */
  LRP_DUMP_BAD_HEADER = 3,      /* HEADER: counts or reserved bits */
  LRP_DUMP_BAD_WIDTH = 4,       /* WIDTH: above 16, or wider than the counts need */
  LRP_DUMP_BAD_PADDING = 5,     /* PADDING: a set bit after a block */
  LRP_DUMP_STALE_TRAILER = 6,   /* TRAILER: not this frame's trailer */
  LRP_DUMP_LENGTH_MISMATCH = 7  /* TRAILER: LENGTH differs from the walk */
};

struct lrp_dump_header {
  uint8_t version;
  uint8_t cfg_id;
  uint32_t frame_number;
  uint8_t profile_b;
  uint8_t zoom;
  uint8_t adapt;
  uint8_t spatial;
  uint8_t pileup;
  uint8_t fine_pileup;
  uint8_t bin_shift;
  uint8_t zoom_shift;
  uint16_t channels;
  uint16_t bins;
  uint16_t shots;
  uint16_t fired[LRP_DUMP_SHIFTS];     /* count[s] */
  uint8_t shifts[LRP_DUMP_CHANNELS];   /* s_c */
  uint16_t length;                     /* beats from header beat 0 to the trailer */
};

/*
 * Decodes the packed frame at the start of a slot of `size` bytes (whole beats only). On
 * LRP_DUMP_OK every bin and header field is filled. On a refusal the header and bins hold
 * what the walk reached and must not be used.
 */
int lrp_dump_decode(const uint8_t *data, size_t size, struct lrp_dump_header *header,
                    uint16_t bins[LRP_DUMP_CHANNELS][LRP_DUMP_BINS]);

/*
 * Decodes one channel's 1,024 bins by walking the widths of the blocks before it. The walk still
 * goes on to the trailer and makes every check of lrp_dump_decode, so a refused frame gives the
 * same status here, but only the wanted channel's counts are stored.
 */
int lrp_dump_decode_channel(const uint8_t *data, size_t size, unsigned channel,
                            struct lrp_dump_header *header, uint16_t bins[LRP_DUMP_BINS]);

const char *lrp_dump_status_name(int status);

#endif
