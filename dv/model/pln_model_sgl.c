#include <stdio.h>

#include "pln_model_int.h"

/* DESCRIPTOR TYPES */
#define SGL_DATA_BLOCK 0x0
#define SGL_BIT_BUCKET 0x1
#define SGL_SEGMENT 0x2
#define SGL_LAST_SEGMENT 0x3

#define SGL_DESC_BYTES 16
#define SGL_READ_BYTES 64
#define SGL_PAGE_BYTES 4096
#define SGL_SEGMENT_MASK (~(uint64_t)7)

/* A walk that runs this long without reaching the transfer length is a loop
 * of segments with no data, which the model stops as a bad segment. */
#define SGL_MAX_DESCRIPTORS (1u << 20)

struct sgl_desc {
  uint64_t addr;
  uint32_t len;
  int type;
  int subtype;
};

struct sgl_walk {
  uint64_t *addr;
  size_t len;
  size_t pos;
  int to_host;
  struct pm_sgl_loss *loss;
};

/* DECODE */
static void sgl_decode(const uint8_t *raw, struct sgl_desc *desc)
{
  int i;

  desc->addr = 0;
  for (i = 7; i >= 0; i--)
    desc->addr = (desc->addr << 8) | raw[i];
  desc->len = (uint32_t)raw[8] | ((uint32_t)raw[9] << 8) | ((uint32_t)raw[10] << 16) |
              ((uint32_t)raw[11] << 24);
  desc->type = raw[15] >> 4;
  desc->subtype = raw[15] & 0xf;
}

static void sgl_fetch(uint64_t addr, struct sgl_desc *desc)
{
  uint8_t raw[SGL_DESC_BYTES];
  int i;

  for (i = 0; i < SGL_DESC_BYTES; i++)
    raw[i] = pm_host_get(addr + (uint64_t)i);
  sgl_decode(raw, desc);
}

static int sgl_segment_type(int type)
{
  return type == SGL_SEGMENT || type == SGL_LAST_SEGMENT;
}

/* LOSSES */
void pm_sgl_loss_init(struct pm_sgl_loss *loss)
{
  loss->exact_pos = PM_SGL_NO_LOSS;
  loss->exact_status = PM_SUCCESS;
  loss->maybe_pos = PM_SGL_NO_LOSS;
  loss->maybe_status = PM_SUCCESS;
}

static void lose_exact(struct pm_sgl_loss *loss, size_t pos, int status)
{
  if (pos < loss->exact_pos) {
    loss->exact_pos = pos;
    loss->exact_status = status;
  }
}

static void lose_maybe(struct pm_sgl_loss *loss, size_t pos, int status)
{
  if (pos < loss->maybe_pos) {
    loss->maybe_pos = pos;
    loss->maybe_status = status;
  }
}

/* A descriptor read takes whole 16-byte beats, so the beats that hold the
 * descriptor decide exactly. The read that brings them may hold up to 64
 * bytes within the segment rounded out to beats and within one 4 KiB page,
 * so an error anywhere in that reach may also fail the descriptor. */
static void descriptor_read(struct pm_sgl_loss *loss, uint64_t addr, size_t pos,
                            uint64_t segment_start, uint64_t segment_end)
{
  uint64_t beat_start = addr & ~(uint64_t)15;
  uint64_t beat_end = (addr + SGL_DESC_BYTES + 15) & ~(uint64_t)15;
  uint64_t reach = SGL_READ_BYTES - 16;
  uint64_t low = beat_start >= reach ? beat_start - reach : 0;
  uint64_t high = beat_end + reach;
  uint64_t page_low = beat_start & ~(uint64_t)(SGL_PAGE_BYTES - 1);
  uint64_t page_high = ((beat_end - 1) & ~(uint64_t)(SGL_PAGE_BYTES - 1)) + SGL_PAGE_BYTES;

  segment_start &= ~(uint64_t)15;
  segment_end = (segment_end + 15) & ~(uint64_t)15;
  if (low < segment_start)
    low = segment_start;
  if (low < page_low)
    low = page_low;
  if (high > segment_end)
    high = segment_end;
  if (high > page_high)
    high = page_high;

  if (pm_window_hit(beat_start, beat_end - beat_start))
    lose_exact(loss, pos, PM_DATA_XFER_ERROR);
  if (pm_window_hit(low, high - low))
    lose_maybe(loss, pos, PM_DATA_XFER_ERROR);
}

/* DATA DESCRIPTORS
 * Bytes past the transfer length are described but never used. */
static int walk_data(struct sgl_walk *walk, const struct sgl_desc *desc)
{
  uint32_t i;

  if (desc->subtype != 0)
    return PM_SGL_TYPE_INVALID;
  if (desc->type == SGL_BIT_BUCKET && !walk->to_host)
    return PM_SGL_TYPE_INVALID;
  if (desc->type != SGL_DATA_BLOCK && desc->type != SGL_BIT_BUCKET)
    return PM_SGL_TYPE_INVALID;

  for (i = 0; i < desc->len && walk->pos < walk->len; i++)
    walk->addr[walk->pos++] = desc->type == SGL_DATA_BLOCK ? desc->addr + i : PM_BIT_BUCKET;
  return PM_SUCCESS;
}

static int segment_ok(const struct sgl_desc *desc)
{
  return desc->len != 0 && desc->len % SGL_DESC_BYTES == 0;
}

/* Walks from SGL1 until the transfer is described. An error stops the walk
 * at the byte position the failing descriptor was needed for. */
static int walk_list(struct sgl_walk *walk, struct sgl_desc desc)
{
  unsigned descriptors = 0;

  for (;;) {
    uint64_t base;
    uint64_t end;
    uint32_t count;
    uint32_t i;
    int last;

    if (walk->pos >= walk->len)
      return PM_SUCCESS;
    if (!sgl_segment_type(desc.type)) {
      int status = walk_data(walk, &desc);

      if (status != PM_SUCCESS)
        return status;
      return walk->pos >= walk->len ? PM_SUCCESS : PM_SGL_DATA_LEN_INVALID;
    }
    if (desc.subtype != 0)
      return PM_SGL_TYPE_INVALID;
    if (!segment_ok(&desc))
      return PM_SGL_SEG_INVALID;

    base = desc.addr & SGL_SEGMENT_MASK;
    count = desc.len / SGL_DESC_BYTES;
    end = base + desc.len;
    last = desc.type == SGL_LAST_SEGMENT;
    for (i = 0; i < count; i++) {
      uint64_t slot = base + (uint64_t)i * SGL_DESC_BYTES;

      if (walk->pos >= walk->len)
        return PM_SUCCESS;
      if (++descriptors > SGL_MAX_DESCRIPTORS) {
        fprintf(stderr, "pln_model: SGL walk stopped after %u descriptors\n", descriptors);
        return PM_SGL_SEG_INVALID;
      }
      descriptor_read(walk->loss, slot, walk->pos, base, end);
      sgl_fetch(slot, &desc);
      if (sgl_segment_type(desc.type)) {
        if (last || i != count - 1)
          return PM_SGL_SEG_INVALID;
        break;
      }
      {
        int status = walk_data(walk, &desc);

        if (status != PM_SUCCESS)
          return status;
      }
    }
    if (walk->pos >= walk->len)
      return PM_SUCCESS;
    if (!sgl_segment_type(desc.type))
      return PM_SGL_DATA_LEN_INVALID;
  }
}

static void walk_fail(struct sgl_walk *walk, int status)
{
  size_t pos;

  if (status == PM_SUCCESS)
    return;
  lose_exact(walk->loss, walk->pos, status);
  for (pos = walk->pos; pos < walk->len; pos++)
    walk->addr[pos] = PM_BIT_BUCKET;
}

/* DATA STREAM */
void pm_sgl_map_data(uint64_t dptr1, uint64_t dptr2, int to_host, uint64_t *addr, size_t len,
                     struct pm_sgl_loss *loss)
{
  struct sgl_walk walk;
  struct sgl_desc first;
  uint8_t raw[SGL_DESC_BYTES];
  int i;

  for (i = 0; i < 8; i++) {
    raw[i] = (uint8_t)(dptr1 >> (8 * i));
    raw[8 + i] = (uint8_t)(dptr2 >> (8 * i));
  }
  sgl_decode(raw, &first);

  walk.addr = addr;
  walk.len = len;
  walk.pos = 0;
  walk.to_host = to_host;
  walk.loss = loss;
  walk_fail(&walk, walk_list(&walk, first));
}

/* METADATA STREAM
 * PSDT 01b: MPTR is the byte address of one contiguous buffer. PSDT 10b:
 * MPTR points to one Data Block descriptor that covers the whole buffer. A
 * fault of the metadata pointer fails block 0. */
void pm_sgl_map_meta(int psdt, uint64_t mptr, int to_host, uint64_t *addr, size_t len,
                     struct pm_sgl_loss *loss)
{
  struct sgl_desc desc;
  int status = PM_SUCCESS;
  size_t pos;

  (void)to_host;
  if (psdt == 1) {
    for (pos = 0; pos < len; pos++)
      addr[pos] = mptr + pos;
    return;
  }

  mptr &= SGL_SEGMENT_MASK;
  descriptor_read(loss, mptr, 0, mptr, mptr + SGL_DESC_BYTES);
  sgl_fetch(mptr, &desc);
  if (desc.type != SGL_DATA_BLOCK || desc.subtype != 0)
    status = PM_SGL_TYPE_INVALID;
  else if (desc.len < len)
    status = PM_SGL_META_LEN_INVALID;

  for (pos = 0; pos < len; pos++)
    addr[pos] = status == PM_SUCCESS ? desc.addr + pos : PM_BIT_BUCKET;
  if (status != PM_SUCCESS)
    lose_exact(loss, 0, status);
}
