#include <stdio.h>
#include <string.h>

#include "../lrp_dump.h"

#define SLOT_BYTES  (2u * LRP_DUMP_MAX_BEATS * LRP_DUMP_BEAT_BYTES)
#define MIN_IMAGES  40
#define MIN_DECODED 15

static uint8_t image[SLOT_BYTES];
static uint16_t bins[LRP_DUMP_CHANNELS][LRP_DUMP_BINS];
static uint8_t expected_bins[LRP_DUMP_CHANNELS * LRP_DUMP_BINS * 2u];

static long read_file(const char *folder, const char *name, const char *suffix, uint8_t *buffer,
                      size_t capacity)
{
  char path[1024];
  FILE *file;
  size_t got;

  snprintf(path, sizeof path, "%s/%s%s", folder, name, suffix);
  file = fopen(path, "rb");
  if (file == NULL)
    return -1;
  got = fread(buffer, 1, capacity, file);
  if (fgetc(file) != EOF)
    got = capacity + 1u;
  fclose(file);
  return (long)got;
}

/* Header fields in the order of vectors.txt */
static int compare_header(const char *name, const struct lrp_dump_header *header, const unsigned long *want,
                          const char *shifts)
{
  unsigned long seen[23];
  unsigned n;
  int bad = 0;

  seen[0] = header->version;
  seen[1] = header->cfg_id;
  seen[2] = header->frame_number;
  seen[3] = header->profile_b;
  seen[4] = header->zoom;
  seen[5] = header->adapt;
  seen[6] = header->spatial;
  seen[7] = header->pileup;
  seen[8] = header->fine_pileup;
  seen[9] = header->bin_shift;
  seen[10] = header->zoom_shift;
  seen[11] = header->channels;
  seen[12] = header->bins;
  seen[13] = header->shots;
  for (n = 0; n < LRP_DUMP_SHIFTS; n++)
    seen[14 + n] = header->fired[n];
  seen[22] = header->length;
  for (n = 0; n < 23; n++) {
    if (seen[n] != want[n]) {
      printf("FAIL %s: header field %u is %lu, the model gives %lu\n", name, n, seen[n], want[n]);
      bad = 1;
    }
  }
  for (n = 0; n < LRP_DUMP_CHANNELS; n++) {
    if (header->shifts[n] != (uint8_t)(shifts[n] - '0')) {
      printf("FAIL %s: shift of channel %u is %u, the model gives %c\n", name, n, header->shifts[n], shifts[n]);
      bad = 1;
    }
  }
  return bad;
}

/* Each channel decoded on its own must give the same bins and status as the whole frame */
static int compare_channels(const char *name, size_t size, int code)
{
  static uint16_t one[LRP_DUMP_BINS];
  struct lrp_dump_header header;
  unsigned channel;
  int bad = 0;

  for (channel = 0; channel < LRP_DUMP_CHANNELS; channel++) {
    int status = lrp_dump_decode_channel(image, size, channel, &header, one);
    if (status != code) {
      printf("FAIL %s: channel %u alone gives %s, the frame %s\n", name, channel, lrp_dump_status_name(status),
             lrp_dump_status_name(code));
      return 1;
    }
    if (code == LRP_DUMP_OK && memcmp(one, bins[channel], sizeof one) != 0) {
      printf("FAIL %s: channel %u alone decodes to other bins\n", name, channel);
      bad = 1;
    }
  }
  return bad;
}

static int compare_bins(const char *name)
{
  unsigned channel;
  unsigned bin;
  unsigned wrong = 0;

  for (channel = 0; channel < LRP_DUMP_CHANNELS; channel++) {
    for (bin = 0; bin < LRP_DUMP_BINS; bin++) {
      size_t at = 2u * (channel * LRP_DUMP_BINS + bin);
      unsigned want = expected_bins[at] | expected_bins[at + 1] << 8;
      if (bins[channel][bin] != want) {
        if (wrong == 0)
          printf("FAIL %s: channel %u bin %u is %u, the model gives %u\n", name, channel, bin,
                 bins[channel][bin], want);
        wrong++;
      }
    }
  }
  if (wrong > 1)
    printf("FAIL %s: %u bins differ in all\n", name, wrong);
  return wrong != 0;
}

int main(int argc, char **argv)
{
  char list_path[1024];
  char line[4096];
  FILE *list;
  int declared = -1;
  int images = 0;
  int decoded = 0;
  int refused = 0;
  int failures = 0;

  if (argc != 2) {
    printf("usage: %s <vector folder>\n", argv[0]);
    return 2;
  }
  snprintf(list_path, sizeof list_path, "%s/vectors.txt", argv[1]);
  list = fopen(list_path, "r");
  if (list == NULL || fgets(line, sizeof line, list) == NULL || sscanf(line, "%d", &declared) != 1) {
    printf("FAIL sw_decoder: cannot read %s\n", list_path);
    return 1;
  }

  while (fgets(line, sizeof line, list) != NULL) {
    char name[256];
    char shifts[LRP_DUMP_CHANNELS + 1];
    unsigned long want[23];
    struct lrp_dump_header header;
    int code;
    int used;
    int status;
    long size;
    unsigned n;

    if (sscanf(line, "%255s %d%n", name, &code, &used) != 2) {
      printf("FAIL sw_decoder: unparsed line %s", line);
      failures++;
      continue;
    }
    images++;
    size = read_file(argv[1], name, ".img", image, sizeof image);
    if (size < 0 || (size_t)size > sizeof image) {
      printf("FAIL %s: image missing or larger than %u bytes\n", name, SLOT_BYTES);
      failures++;
      continue;
    }
    memset(&header, 0, sizeof header);
    status = lrp_dump_decode(image, (size_t)size, &header, bins);

    if (code != LRP_DUMP_OK) {
      if (status != code) {
        printf("FAIL %s: decoder gives %s, the model refuses it as %s\n", name, lrp_dump_status_name(status),
               lrp_dump_status_name(code));
        failures++;
      } else if (compare_channels(name, (size_t)size, code)) {
        failures++;
      } else {
        refused++;
      }
      continue;
    }

    {
      const char *rest = line + used;
      int consumed;
      for (n = 0; n < 23; n++) {
        if (sscanf(rest, "%lu%n", &want[n], &consumed) != 1)
          break;
        rest += consumed;
      }
      if (n != 23 || sscanf(rest, "%64s", shifts) != 1 || strlen(shifts) != LRP_DUMP_CHANNELS) {
        printf("FAIL %s: unparsed expectation\n", name);
        failures++;
        continue;
      }
    }
    if (status != LRP_DUMP_OK) {
      printf("FAIL %s: decoder refuses it as %s, the model decodes it\n", name, lrp_dump_status_name(status));
      failures++;
      continue;
    }
    if (read_file(argv[1], name, ".bins", expected_bins, sizeof expected_bins) != (long)sizeof expected_bins) {
      printf("FAIL %s: model bins missing\n", name);
      failures++;
      continue;
    }
    if (compare_header(name, &header, want, shifts) | compare_bins(name) |
        compare_channels(name, (size_t)size, LRP_DUMP_OK))
      failures++;
    else
      decoded++;
  }
  fclose(list);

  if (images != declared || images < MIN_IMAGES || decoded < MIN_DECODED) {
    printf("FAIL sw_decoder: %d images read of %d listed, %d decoded, need %d and %d\n", images, declared,
           decoded, MIN_IMAGES, MIN_DECODED);
    failures++;
  }
  if (failures) {
    printf("FAIL sw_decoder: %d of %d images wrong\n", failures, images);
    return 1;
  }
  printf("PASS sw_decoder %d images, %d decoded to the model's bins and header, %d refused with the model's code, "
         "each also channel by channel\n", images, decoded, refused);
  return 0;
}
