#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "pln_model_int.h"

#define OPC_FLUSH 0x00
#define OPC_WRITE 0x01
#define OPC_READ 0x02
#define OPC_COMPARE 0x05
#define OPC_WRITE_ZEROES 0x08
#define OPC_DSM 0x09
#define OPC_ZONE_APPEND 0x7d

#define PIREMAP_BIT 25

#define DSM_AD (1u << 2)
#define DSM_RANGE_BYTES 16
#define DSM_MAX_RANGES 256

#define PRCHK_GUARD 4
#define PRCHK_APPTAG 2
#define PRCHK_REFTAG 1

#define NO_LOSS PM_SGL_NO_LOSS
#define BIT_BUCKET PM_BIT_BUCKET
#define LIST_GROUP_BYTES 64
#define LIST_READ_BYTES 64

/* A command's host buffer as one address per byte, in stream order. The
 * stream loses its addresses from loss_exact on when a list read that the
 * command needs fails, and may lose them from loss_group on when a failed
 * list read of up to 64 bytes also holds an earlier entry. An SGL fault
 * loses them with its own status. */
struct host_stream {
  uint64_t *addr;
  size_t len;
  size_t loss_exact;
  size_t loss_group;
  int exact_status;
  int group_status;
};

struct io_cmd {
  int opcode;
  int nsid;
  const struct pm_ns *ns;
  uint64_t slba;
  int nblk;
  int psdt;
  uint64_t dptr1;
  uint64_t dptr2;
  uint64_t mptr;
  int pract;
  int prchk;
  int stc;
  uint32_t cdw3;
  uint32_t ilbrt;
  uint16_t lbat;
  uint16_t lbatm;

  int data_bytes;
  int media_bytes;
  int pi_on;
  int guard64;
  int pi_size;
  int ref_bits;       /* R, the reference tag width */
  uint64_t reftag;    /* initial reference tag */
  uint64_t stag;      /* storage tag of the command */
  uint64_t stag_mask; /* LBSTM bits within the storage tag */
  int insert;
  int host_data;   /* bytes a block in the data stream */
  int host_meta;   /* bytes a block in the separate metadata buffer */

  /* An append writes block i at media_slba + i and, with remap, gives it
     the reference tag remap_base + i. no_media leaves the media image
     alone and no_faults ignores write fault marks. */
  uint64_t media_slba;
  int remap;
  uint64_t remap_base;
  int no_media;
  int no_faults;

  struct host_stream data;
  struct host_stream meta;
};

/* Outcome of a command, first failing block in LBA order. */
struct io_result {
  int status;
  int block;
  int alt_status;
};

/* CRC-16 T10-DIF */
uint16_t pm_crc16_update(uint16_t crc, const uint8_t *bytes, size_t len)
{
  size_t i;
  int bit;

  for (i = 0; i < len; i++) {
    crc ^= (uint16_t)(bytes[i] << 8);
    for (bit = 0; bit < 8; bit++)
      crc = (crc & 0x8000) ? (uint16_t)((crc << 1) ^ 0x8bb7) : (uint16_t)(crc << 1);
  }
  return crc;
}

int pm_crc16(const unsigned char *bytes, int len)
{
  return pm_crc16_update(0, bytes, (size_t)len);
}

/* PROTECTION INFORMATION
 * The 16-bit guard format is the 64-bit one with a 32-bit space and STS 0. */
static uint64_t low_bits(int width)
{
  return width >= 64 ? ~(uint64_t)0 : ((uint64_t)1 << width) - 1;
}

static int pi_offset(const struct io_cmd *cmd)
{
  return cmd->data_bytes + (cmd->ns->pi_first ? 0 : cmd->ns->ms - cmd->pi_size);
}

static uint64_t expected_reftag(const struct io_cmd *cmd, int index)
{
  uint64_t reftag = cmd->ns->pit == 3 ? cmd->reftag : cmd->reftag + (uint64_t)index;

  return reftag & low_bits(cmd->ref_bits);
}

static uint64_t block_guard(const struct io_cmd *cmd, const uint8_t *block)
{
  if (cmd->guard64)
    return pm_crc64(block, (size_t)pi_offset(cmd));
  return pm_crc16_update(0, block, (size_t)pi_offset(cmd));
}

static uint64_t get_be(const uint8_t *bytes, int len)
{
  uint64_t value = 0;
  int i;

  for (i = 0; i < len; i++)
    value = (value << 8) | bytes[i];
  return value;
}

static void put_be(uint8_t *bytes, int len, uint64_t value)
{
  int i;

  for (i = len - 1; i >= 0; i--) {
    bytes[i] = (uint8_t)value;
    value >>= 8;
  }
}

/* Guard, application tag and space widths in bytes */
static int guard_bytes(const struct io_cmd *cmd)
{
  return cmd->guard64 ? 8 : 2;
}

static int space_bytes(const struct io_cmd *cmd)
{
  return cmd->guard64 ? 6 : 4;
}

static uint64_t written_reftag(const struct io_cmd *cmd, int index)
{
  if (cmd->remap)
    return (cmd->remap_base + (uint64_t)index) & low_bits(cmd->ref_bits);
  return expected_reftag(cmd, index);
}

static void pi_generate(const struct io_cmd *cmd, uint8_t *block, int index)
{
  uint8_t *pi = block + pi_offset(cmd);
  int glen = guard_bytes(cmd);
  uint64_t space = (cmd->stag << cmd->ref_bits) | written_reftag(cmd, index);

  put_be(pi, glen, block_guard(cmd, block));
  put_be(pi + glen, 2, cmd->lbat);
  put_be(pi + glen + 2, space_bytes(cmd), space);
}

/* The reference tag bits of a checked block take the remapped tag, and
 * the guard, application tag and storage tag stay. */
static void pi_remap(const struct io_cmd *cmd, uint8_t *block, int index)
{
  uint8_t *pi = block + pi_offset(cmd) + guard_bytes(cmd) + 2;
  uint64_t mask = low_bits(cmd->ref_bits);
  uint64_t space;

  if (!cmd->remap || cmd->ref_bits == 0)
    return;
  space = get_be(pi, space_bytes(cmd));
  space = (space & ~mask) | written_reftag(cmd, index);
  put_be(pi, space_bytes(cmd), space);
}

static int pi_check(const struct io_cmd *cmd, const uint8_t *block, int index)
{
  const uint8_t *pi = block + pi_offset(cmd);
  int glen = guard_bytes(cmd);
  uint64_t guard = get_be(pi, glen);
  uint16_t apptag = (uint16_t)get_be(pi + glen, 2);
  uint64_t space = get_be(pi + glen + 2, space_bytes(cmd));
  uint64_t ref_mask = low_bits(cmd->ref_bits);
  uint64_t reftag = space & ref_mask;
  uint64_t stag = cmd->ref_bits >= 48 ? 0 : space >> cmd->ref_bits;

  if (!cmd->pi_on || cmd->prchk == 0)
    return PM_SUCCESS;

  if (apptag == 0xffff && (cmd->ns->pit != 3 || reftag == ref_mask))
    return PM_SUCCESS;

  if ((cmd->prchk & PRCHK_GUARD) && guard != block_guard(cmd, block))
    return PM_GUARD_CHECK;
  if ((cmd->prchk & PRCHK_APPTAG) && ((apptag ^ cmd->lbat) & cmd->lbatm))
    return PM_APPTAG_CHECK;
  if ((cmd->prchk & PRCHK_REFTAG) && cmd->ref_bits > 0 && reftag != expected_reftag(cmd, index))
    return PM_REFTAG_CHECK;
  if ((cmd->prchk & PRCHK_APPTAG) && cmd->stc && ((stag ^ cmd->stag) & cmd->stag_mask))
    return PM_STORAGE_TAG_CHECK;
  return PM_SUCCESS;
}

/* HOST STREAMS */
static int stream_alloc(struct host_stream *stream, size_t len)
{
  stream->len = len;
  stream->loss_exact = NO_LOSS;
  stream->loss_group = NO_LOSS;
  stream->exact_status = PM_DATA_XFER_ERROR;
  stream->group_status = PM_DATA_XFER_ERROR;
  stream->addr = len ? malloc(len * sizeof(uint64_t)) : NULL;
  return len == 0 || stream->addr != NULL;
}

static void stream_free(struct host_stream *stream)
{
  free(stream->addr);
  stream->addr = NULL;
}

static void stream_fill(struct host_stream *stream, size_t *pos, uint64_t addr, size_t len)
{
  size_t i;

  for (i = 0; i < len && *pos < stream->len; i++)
    stream->addr[(*pos)++] = addr == BIT_BUCKET ? BIT_BUCKET : addr + i;
}

/* List slots of one list page that the walk needs, in order. */
struct list_run {
  uint64_t slot[PM_PAGE_BYTES / 8];
  size_t pos[PM_PAGE_BYTES / 8];
  int count;
};

/* A list read takes whole 16-byte beats, so the beat that holds a slot
 * decides exactly. The read that brings it may hold up to 64 bytes, from the
 * beat of the page's first slot to the end of the 64-byte group of its last
 * one, and need not start on a 64-byte boundary, so an error anywhere in
 * that reach may also fail the slot. */
static void list_run_loss(struct host_stream *stream, struct list_run *run)
{
  uint64_t reach = LIST_READ_BYTES - 16;
  uint64_t run_low;
  uint64_t run_high;
  int i;

  if (run->count == 0)
    return;
  run_low = run->slot[0] & ~(uint64_t)15;
  run_high = (run->slot[run->count - 1] | (uint64_t)(LIST_GROUP_BYTES - 1)) + 1;

  for (i = 0; i < run->count; i++) {
    uint64_t beat = run->slot[i] & ~(uint64_t)15;
    uint64_t low = beat >= run_low + reach ? beat - reach : run_low;
    uint64_t high = beat + 16 + reach < run_high ? beat + 16 + reach : run_high;
    size_t pos = run->pos[i];

    if (pm_window_hit(beat, 16) && pos < stream->loss_exact)
      stream->loss_exact = pos;
    if (pm_window_hit(low, high - low) && pos < stream->loss_group)
      stream->loss_group = pos;
  }
  run->count = 0;
}

static void list_run_add(struct list_run *run, uint64_t slot, size_t pos)
{
  run->slot[run->count] = slot;
  run->pos[run->count] = pos;
  run->count++;
}

static void stream_contiguous(struct host_stream *stream, uint64_t base)
{
  size_t pos = 0;

  stream_fill(stream, &pos, base, stream->len);
}

/* PRP WALK */
static void prp_walk(const struct io_cmd *cmd, struct host_stream *stream)
{
  static struct list_run run;
  size_t pos = 0;
  size_t first = PM_PAGE_BYTES - (size_t)(cmd->dptr1 & 0xfff);
  size_t remaining;
  uint64_t slot;

  stream_fill(stream, &pos, cmd->dptr1, first);
  if (pos >= stream->len)
    return;

  remaining = stream->len - pos;
  if (remaining <= PM_PAGE_BYTES) {
    stream_fill(stream, &pos, cmd->dptr2 & ~(uint64_t)0xfff, remaining);
    return;
  }

  run.count = 0;
  slot = cmd->dptr2 & ~(uint64_t)7;
  while (pos < stream->len) {
    size_t pages = (stream->len - pos + PM_PAGE_BYTES - 1) / PM_PAGE_BYTES;
    uint64_t slot_offset = slot & 0xfff;
    int last_slot = slot_offset == PM_PAGE_BYTES - 8;

    list_run_add(&run, slot, pos);
    if (last_slot && pages > 1) {
      list_run_loss(stream, &run);
      slot = pm_host_get64(slot) & ~(uint64_t)0xfff;
      continue;
    }

    stream_fill(stream, &pos, pm_host_get64(slot) & ~(uint64_t)0xfff, PM_PAGE_BYTES);
    slot += 8;
  }
  list_run_loss(stream, &run);
}

/* SGL WALK */
static void stream_sgl_loss(struct host_stream *stream, const struct pm_sgl_loss *loss)
{
  if (loss->exact_pos < stream->loss_exact) {
    stream->loss_exact = loss->exact_pos;
    stream->exact_status = loss->exact_status;
  }
  if (loss->maybe_pos < stream->loss_group) {
    stream->loss_group = loss->maybe_pos;
    stream->group_status = loss->maybe_status;
  }
}

static int map_sgl(struct io_cmd *cmd, int to_host)
{
  struct pm_sgl_loss loss;

  pm_sgl_loss_init(&loss);
  pm_sgl_map_data(cmd->dptr1, cmd->dptr2, to_host, cmd->data.addr, cmd->data.len, &loss);
  stream_sgl_loss(&cmd->data, &loss);
  if (cmd->meta.len != 0) {
    pm_sgl_loss_init(&loss);
    pm_sgl_map_meta(cmd->psdt, cmd->mptr, to_host, cmd->meta.addr, cmd->meta.len, &loss);
    stream_sgl_loss(&cmd->meta, &loss);
  }
  return PM_SUCCESS;
}

/* Build the host streams of a data command. Returns a status found in the
 * descriptors themselves, before any block moves. */
static int map_host(struct io_cmd *cmd, int to_host)
{
  size_t blocks = (size_t)cmd->nblk;

  if (!stream_alloc(&cmd->data, blocks * (size_t)cmd->host_data) ||
      !stream_alloc(&cmd->meta, blocks * (size_t)cmd->host_meta)) {
    fprintf(stderr, "pln_model: out of memory\n");
    abort();
  }

  if (cmd->psdt != 0)
    return map_sgl(cmd, to_host);

  prp_walk(cmd, &cmd->data);
  stream_contiguous(&cmd->meta, cmd->mptr);
  return PM_SUCCESS;
}

/* BLOCK ACCESS */
struct block_span {
  size_t data_pos;
  size_t meta_pos;
};

static struct block_span block_span(const struct io_cmd *cmd, int index)
{
  struct block_span span;

  span.data_pos = (size_t)index * (size_t)cmd->host_data;
  span.meta_pos = (size_t)index * (size_t)cmd->host_meta;
  return span;
}

/* The status a block gets from a lost part of its host span, or
 * PM_SUCCESS. The data stream decides before the metadata stream, except
 * that an SGL error of either wins over a failed descriptor read. */
static int span_lost(const struct io_cmd *cmd, int index, int group)
{
  struct block_span span = block_span(cmd, index);
  size_t data_loss = group ? cmd->data.loss_group : cmd->data.loss_exact;
  size_t meta_loss = group ? cmd->meta.loss_group : cmd->meta.loss_exact;
  int data_status = PM_SUCCESS;
  int meta_status = PM_SUCCESS;

  if (data_loss != NO_LOSS && data_loss < span.data_pos + (size_t)cmd->host_data)
    data_status = group ? cmd->data.group_status : cmd->data.exact_status;
  if (meta_loss != NO_LOSS && meta_loss < span.meta_pos + (size_t)cmd->host_meta)
    meta_status = group ? cmd->meta.group_status : cmd->meta.exact_status;
  if (data_status == PM_SUCCESS ||
      (data_status == PM_DATA_XFER_ERROR && meta_status != PM_SUCCESS))
    return meta_status;
  return data_status;
}

/* Window hits of a block's host bytes. Every contiguous run [a, b) of them
 * is moved in bursts that start at a and end on a beat boundary, so bytes up
 * to the next 16-byte boundary take part (WINDOW_HIT). A controller that
 * also aligns the start of a burst would touch the bytes from the beat
 * boundary below a as well (WINDOW_MAYBE). */
enum window_result { WINDOW_NONE, WINDOW_MAYBE, WINDOW_HIT };

static enum window_result run_window(uint64_t start, uint64_t end)
{
  uint64_t beat_end = (end + 15) & ~(uint64_t)15;

  if (pm_window_hit(start, beat_end - start))
    return WINDOW_HIT;
  if (pm_window_hit(start & ~(uint64_t)15, beat_end - (start & ~(uint64_t)15)))
    return WINDOW_MAYBE;
  return WINDOW_NONE;
}

static enum window_result stream_window(const struct host_stream *stream, size_t pos, int len)
{
  enum window_result worst = WINDOW_NONE;
  int i = 0;

  while (i < len) {
    uint64_t start = stream->addr[pos + (size_t)i];
    uint64_t end = start + 1;
    enum window_result hit;

    i++;
    if (start == BIT_BUCKET)
      continue;
    while (i < len && stream->addr[pos + (size_t)i] == end) {
      end++;
      i++;
    }
    hit = run_window(start, end);
    if (hit > worst)
      worst = hit;
  }
  return worst;
}

static enum window_result span_window(const struct io_cmd *cmd, int index)
{
  struct block_span span = block_span(cmd, index);
  enum window_result data = stream_window(&cmd->data, span.data_pos, cmd->host_data);
  enum window_result meta = stream_window(&cmd->meta, span.meta_pos, cmd->host_meta);

  return data > meta ? data : meta;
}

static void stream_gather(const struct host_stream *stream, size_t pos, int len, uint8_t *bytes)
{
  int i;

  for (i = 0; i < len; i++) {
    uint64_t addr = stream->addr[pos + (size_t)i];

    bytes[i] = addr == BIT_BUCKET ? 0 : pm_host_get(addr);
  }
}

static void stream_scatter(const struct host_stream *stream, size_t pos, int len,
                           const uint8_t *bytes, int mark)
{
  int i;

  for (i = 0; i < len; i++) {
    uint64_t addr = stream->addr[pos + (size_t)i];

    if (addr == BIT_BUCKET)
      continue;
    if (mark)
      pm_host_mark(addr, 1);
    else
      pm_host_put(addr, bytes[i]);
  }
}

/* Host format of a block into media format: data then metadata, with the PI
 * generated for PRACT. */
static void host_to_media(const struct io_cmd *cmd, int index, uint8_t *block)
{
  struct block_span span = block_span(cmd, index);

  memset(block, 0, PM_MAX_BLOCK_BYTES);
  stream_gather(&cmd->data, span.data_pos, cmd->host_data, block);
  if (cmd->host_meta)
    stream_gather(&cmd->meta, span.meta_pos, cmd->host_meta, block + cmd->data_bytes);
  if (cmd->pi_on && cmd->pract)
    pi_generate(cmd, block, index);
}

static void media_to_host(const struct io_cmd *cmd, int index, const uint8_t *block, int mark)
{
  struct block_span span = block_span(cmd, index);
  int meta_in_data = cmd->host_data - cmd->data_bytes;

  stream_scatter(&cmd->data, span.data_pos, cmd->data_bytes, block, mark);
  if (meta_in_data)
    stream_scatter(&cmd->data, span.data_pos + (size_t)cmd->data_bytes, meta_in_data,
                   block + cmd->data_bytes, mark);
  if (cmd->host_meta)
    stream_scatter(&cmd->meta, span.meta_pos, cmd->host_meta, block + cmd->data_bytes, mark);
}

static void mark_all_host(const struct io_cmd *cmd)
{
  int index;

  for (index = 0; index < cmd->nblk; index++)
    media_to_host(cmd, index, NULL, 1);
}

static void mark_media_from(const struct io_cmd *cmd, int first, int end)
{
  int index;

  if (cmd->no_media)
    return;
  for (index = first; index < end; index++)
    pm_media_mark(cmd->nsid, cmd->media_slba + (uint64_t)index, cmd->media_bytes);
}

/* RESULTS */
static void result_init(struct io_result *result)
{
  result->status = PM_SUCCESS;
  result->block = -1;
  result->alt_status = PM_NO_ALT;
}

static int result_failed(const struct io_result *result)
{
  return result->block >= 0;
}

static void result_fail(struct io_result *result, int index, int status)
{
  if (status == PM_SUCCESS || result_failed(result))
    return;
  result->status = status;
  result->block = index;
}

/* The first block whose transfer may fail or not, depending on how the
 * controller groups its list reads and aligns its bursts, or nblk. */
static int uncertain_block(const struct io_cmd *cmd)
{
  int index;

  for (index = 0; index < cmd->nblk; index++)
    if (span_lost(cmd, index, 1) || span_window(cmd, index) == WINDOW_MAYBE)
      return index;
  return cmd->nblk;
}

static void allow_status(struct io_result *result, int index, int status)
{
  if (result->status == status)
    return;
  if (!result_failed(result) || index <= result->block)
    result->alt_status = status;
}

static void allow_transfer_error(struct io_result *result, int index)
{
  allow_status(result, index, PM_DATA_XFER_ERROR);
}

/* READ */
static void do_read(struct io_cmd *cmd, struct io_result *result)
{
  uint8_t block[PM_MAX_BLOCK_BYTES];
  int list_failed = 0;
  int list_maybe = 0;
  int lost_status = PM_DATA_XFER_ERROR;
  int index;

  for (index = 0; index < cmd->nblk; index++) {
    uint64_t lba = cmd->slba + (uint64_t)index;
    int lost = span_lost(cmd, index, 0);
    enum window_result window = lost ? WINDOW_NONE : span_window(cmd, index);
    int unrecovered = pm_media_error_of(cmd->nsid, lba) == PM_MEDIA_UNRECOVERED;
    int status;

    pm_media_get(cmd->nsid, lba, block, cmd->media_bytes);
    /* an SGL fault of the block wins over an error response of its data */
    if (lost)
      status = lost;
    else if (window == WINDOW_HIT)
      status = PM_DATA_XFER_ERROR;
    else if (unrecovered)
      status = PM_UNRECOVERED_READ;
    else
      status = pi_check(cmd, block, index);
    result_fail(result, index, status);
    if (lost && !list_failed && !list_maybe)
      lost_status = lost;
    else if (!list_failed && !list_maybe && span_lost(cmd, index, 1))
      lost_status = span_lost(cmd, index, 1);
    list_failed |= lost != PM_SUCCESS;
    list_maybe |= span_lost(cmd, index, 1) != PM_SUCCESS;
    if (window == WINDOW_MAYBE)
      allow_transfer_error(result, index);

    if (!lost)
      media_to_host(cmd, index, block, window != WINDOW_NONE || unrecovered);
  }

  /* A failed list read or SGL cancels the backend command while earlier
     blocks may still be in flight, so neither their delivery nor their status
     is fixed. */
  if (list_failed || list_maybe) {
    mark_all_host(cmd);
    allow_status(result, 0, lost_status);
  }
}

/* WRITE AND COMPARE */
static int blocks_differ(const struct io_cmd *cmd, const uint8_t *host, const uint8_t *media)
{
  return memcmp(host, media, (size_t)cmd->media_bytes) != 0;
}

static void do_write(struct io_cmd *cmd, struct io_result *result, int compare)
{
  uint8_t block[PM_MAX_BLOCK_BYTES];
  uint8_t media[PM_MAX_BLOCK_BYTES];
  int uncertain = uncertain_block(cmd);
  int write_fault = 0;
  int index;

  for (index = 0; index < cmd->nblk && !result_failed(result); index++) {
    uint64_t lba = cmd->media_slba + (uint64_t)index;
    int error = cmd->no_faults ? PM_MEDIA_OK : pm_media_error_of(cmd->nsid, lba);
    int pi_status = PM_SUCCESS;
    int status = PM_SUCCESS;

    host_to_media(cmd, index, block);
    if (!cmd->pract)
      pi_status = pi_check(cmd, block, index);

    /* An SGL fault of the block wins over an error response of its data. A
       block that fails its PI check goes to the backend flagged, and the
       backend neither writes nor compares it, so it has no media error. */
    if (span_lost(cmd, index, 0)) {
      status = span_lost(cmd, index, 0);
    } else if (span_window(cmd, index) == WINDOW_HIT) {
      status = PM_DATA_XFER_ERROR;
    } else if (pi_status != PM_SUCCESS) {
      status = pi_status;
    } else if (compare) {
      pm_media_get(cmd->nsid, lba, media, cmd->media_bytes);
      if (error == PM_MEDIA_UNRECOVERED)
        status = PM_UNRECOVERED_READ;
      else if (blocks_differ(cmd, block, media))
        status = PM_COMPARE_FAILURE;
    } else if (error == PM_MEDIA_WRITE_FAULT) {
      status = PM_WRITE_FAULT;
      write_fault = 1;
    }
    result_fail(result, index, status);

    if (!compare && !result_failed(result) && !cmd->no_media) {
      if (!cmd->pract)
        pi_remap(cmd, block, index);
      pm_media_put(cmd->nsid, lba, block, cmd->media_bytes);
    }
  }

  /* The backend may or may not have written the blocks after a fault. */
  if (write_fault)
    mark_media_from(cmd, result->block, cmd->nblk);

  if (uncertain < cmd->nblk && (!result_failed(result) || uncertain <= result->block)) {
    if (!compare)
      mark_media_from(cmd, uncertain, result_failed(result) ? result->block : cmd->nblk);
    allow_transfer_error(result, uncertain);
  }
}

/* WRITE ZEROES */
static void do_write_zeroes(struct io_cmd *cmd, struct io_result *result)
{
  uint8_t block[PM_MAX_BLOCK_BYTES];
  int index;

  for (index = 0; index < cmd->nblk; index++) {
    uint64_t lba = cmd->slba + (uint64_t)index;

    if (pm_media_error_of(cmd->nsid, lba) == PM_MEDIA_WRITE_FAULT) {
      result_fail(result, index, PM_WRITE_FAULT);
      mark_media_from(cmd, index, cmd->nblk);
      return;
    }
    memset(block, 0, sizeof(block));
    if (cmd->pi_on && cmd->pract)
      pi_generate(cmd, block, index);
    pm_media_put(cmd->nsid, lba, block, cmd->media_bytes);
  }
}

/* FIELD CHECKS */
static void decode(const uint32_t *sqe, struct io_cmd *cmd)
{
  uint32_t cdw12 = sqe[12];

  memset(cmd, 0, sizeof(*cmd));
  cmd->opcode = (int)(sqe[0] & 0xff);
  cmd->psdt = (int)((sqe[0] >> 14) & 3);
  cmd->mptr = sqe[4] | ((uint64_t)sqe[5] << 32);
  cmd->dptr1 = sqe[6] | ((uint64_t)sqe[7] << 32);
  cmd->dptr2 = sqe[8] | ((uint64_t)sqe[9] << 32);
  cmd->slba = sqe[10] | ((uint64_t)sqe[11] << 32);
  cmd->nblk = (int)(cdw12 & 0xffff) + 1;
  cmd->pract = (int)((cdw12 >> 29) & 1);
  cmd->prchk = (int)((cdw12 >> 26) & 7);
  cmd->stc = (int)((cdw12 >> 24) & 1);
  cmd->cdw3 = sqe[3];
  cmd->ilbrt = sqe[14];
  cmd->lbat = (uint16_t)(sqe[15] & 0xffff);
  cmd->lbatm = (uint16_t)(sqe[15] >> 16);
  cmd->media_slba = cmd->slba;
}

/* The 64-bit guard tag field is CDW3[15:0] above CDW14, with the storage
 * tag in its upper STS bits. */
static void derive_tags(struct io_cmd *cmd)
{
  const struct pm_ns *ns = cmd->ns;
  uint64_t field;

  if (!cmd->guard64) {
    cmd->ref_bits = 32;
    cmd->reftag = cmd->ilbrt;
    cmd->stag = 0;
    cmd->stag_mask = 0;
    return;
  }

  field = ((uint64_t)(cmd->cdw3 & 0xffff) << 32) | cmd->ilbrt;
  cmd->ref_bits = 48 - ns->sts;
  cmd->reftag = field & low_bits(cmd->ref_bits);
  cmd->stag = cmd->ref_bits >= 48 ? 0 : field >> cmd->ref_bits;
  cmd->stag_mask = ns->lbstm & low_bits(ns->sts);
}

static void derive_format(struct io_cmd *cmd)
{
  const struct pm_ns *ns = cmd->ns;

  cmd->data_bytes = ns->lba4k ? 4096 : 512;
  cmd->media_bytes = cmd->data_bytes + ns->ms;
  cmd->guard64 = ns->pif == 2;
  cmd->pi_size = cmd->guard64 ? 16 : 8;
  cmd->pi_on = ns->pit != 0 && ns->ms >= cmd->pi_size;
  cmd->insert = cmd->pi_on && cmd->pract && ns->ms == cmd->pi_size;
  derive_tags(cmd);

  if (cmd->insert) {
    cmd->host_data = cmd->data_bytes;
    cmd->host_meta = 0;
  } else if (ns->ext) {
    cmd->host_data = cmd->media_bytes;
    cmd->host_meta = 0;
  } else {
    cmd->host_data = cmd->data_bytes;
    cmd->host_meta = ns->ms;
  }
}

static int nsid_ok(uint32_t nsid)
{
  return nsid >= 1 && nsid <= (uint32_t)pm.num_ns && nsid <= PM_MAX_NS && pm.ns[nsid].active;
}

/* Parameter error locations, bit [10:8] and byte [7:0] in the SQE */
#define LOC_FUSE 0x0001
#define LOC_PSDT 0x0601
#define LOC_NSID 0x0004
#define LOC_PRP1 0x0018
#define LOC_SLBA 0x0028
#define LOC_NLB 0x0030
#define LOC_ILBRT 0x0038
#define LOC_CDW3 0x000c
#define LOC_PIREMAP 0x0133

static int field_error(int status, int location)
{
  pm.error_location = location;
  return status;
}

/* FUSE, NSID, PSDT and PRP1 offset, the checks that Dataset Management
 * shares with the data commands. */
static int check_entry(const uint32_t *sqe, struct io_cmd *cmd)
{
  int data_command = cmd->opcode != OPC_WRITE_ZEROES;

  if ((sqe[0] >> 8) & 3)
    return field_error(PM_INVALID_FIELD, LOC_FUSE);
  if (!nsid_ok(sqe[1]))
    return field_error(PM_INVALID_NAMESPACE, LOC_NSID);
  cmd->nsid = (int)sqe[1];
  cmd->ns = &pm.ns[cmd->nsid];

  if (data_command && (cmd->psdt == 3 || (cmd->psdt != 0 && !pm.sw.sgl)))
    return field_error(PM_INVALID_FIELD, LOC_PSDT);
  if (data_command && cmd->psdt == 0 && (cmd->dptr1 & 3))
    return field_error(PM_PRP_OFFSET_INVALID, LOC_PRP1);
  return PM_SUCCESS;
}

static int check_fields(const uint32_t *sqe, struct io_cmd *cmd)
{
  int data_command = cmd->opcode != OPC_WRITE_ZEROES;
  uint64_t last;
  uint64_t bytes;
  int status = check_entry(sqe, cmd);

  if (status != PM_SUCCESS)
    return status;
  derive_format(cmd);

  last = cmd->slba + (uint64_t)cmd->nblk;
  if (last < cmd->slba || last > cmd->ns->nsze)
    return field_error(PM_LBA_OUT_OF_RANGE, LOC_SLBA);

  bytes = (uint64_t)cmd->nblk * (uint64_t)(pm.sw.mdts_meta ? cmd->host_data : cmd->data_bytes);
  if (data_command && bytes > PM_MDTS_BYTES)
    return field_error(PM_INVALID_FIELD, LOC_NLB);

  if (cmd->ns->pit == 1 && cmd->pi_on && (cmd->prchk & PRCHK_REFTAG) && cmd->ref_bits > 0 &&
      cmd->reftag != (cmd->slba & low_bits(cmd->ref_bits))) {
    uint64_t differ = (cmd->reftag ^ cmd->slba) & low_bits(cmd->ref_bits);

    return field_error(PM_INVALID_PI, (differ & 0xffffffffu) ? LOC_ILBRT : LOC_CDW3);
  }
  return PM_SUCCESS;
}

/* DATASET MANAGEMENT
 * The range list moves like a Write of one block of (NR + 1) x 16 bytes
 * with no metadata, so a Bit Bucket is a descriptor type error. */
static void range_fields(const uint8_t *range, uint64_t *slba, uint64_t *blocks)
{
  int i;

  *blocks = 0;
  *slba = 0;
  for (i = 3; i >= 0; i--)
    *blocks = (*blocks << 8) | range[4 + i];
  for (i = 7; i >= 0; i--)
    *slba = (*slba << 8) | range[8 + i];
}

static int range_fails(const uint8_t *range, uint64_t nsze)
{
  uint64_t slba;
  uint64_t blocks;

  range_fields(range, &slba, &blocks);
  return blocks != 0 && (slba + blocks < slba || slba + blocks > nsze);
}

static void deallocate_block(struct pm_media_block *block, void *context)
{
  pm_media_deallocate(block->nsid, block->lba);
  if (*(const int *)context)
    pm_media_mark(block->nsid, block->lba, PM_MAX_BLOCK_BYTES);
}

static void deallocate_ranges(const struct io_cmd *cmd, const uint8_t *list, int ranges, int mark)
{
  uint64_t slba;
  uint64_t blocks;
  int r;

  for (r = 0; r < ranges; r++) {
    range_fields(list + r * DSM_RANGE_BYTES, &slba, &blocks);
    pm_media_each(cmd->nsid, slba, blocks, deallocate_block, &mark);
  }
}

static void dataset_management(const uint32_t *sqe, struct io_cmd *cmd, struct io_result *result)
{
  uint8_t list[DSM_MAX_RANGES * DSM_RANGE_BYTES];
  int ranges = (int)(sqe[10] & 0xff) + 1;
  int status = check_entry(sqe, cmd);
  int uncertain;
  int r;

  if (status != PM_SUCCESS) {
    result->status = status;
    return;
  }
  if (!(sqe[11] & DSM_AD))
    return;

  cmd->nblk = 1;
  cmd->host_data = ranges * DSM_RANGE_BYTES;
  cmd->host_meta = 0;
  if (!stream_alloc(&cmd->data, (size_t)cmd->host_data) || !stream_alloc(&cmd->meta, 0)) {
    fprintf(stderr, "pln_model: out of memory\n");
    abort();
  }
  if (cmd->psdt != 0) {
    struct pm_sgl_loss loss;

    pm_sgl_loss_init(&loss);
    pm_sgl_map_data(cmd->dptr1, cmd->dptr2, 0, cmd->data.addr, cmd->data.len, &loss);
    stream_sgl_loss(&cmd->data, &loss);
  } else {
    prp_walk(cmd, &cmd->data);
  }

  status = span_lost(cmd, 0, 0);
  if (status == PM_SUCCESS && span_window(cmd, 0) == WINDOW_HIT)
    status = PM_DATA_XFER_ERROR;
  uncertain = span_lost(cmd, 0, 1) != PM_SUCCESS || span_window(cmd, 0) == WINDOW_MAYBE;
  if (status == PM_SUCCESS) {
    stream_gather(&cmd->data, 0, cmd->host_data, list);
    for (r = 0; r < ranges && status == PM_SUCCESS; r++)
      if (range_fails(list + r * DSM_RANGE_BYTES, cmd->ns->nsze))
        status = PM_LBA_OUT_OF_RANGE;
  }
  result_fail(result, 0, status);

  /* A list read that may fail leaves the ranges either deallocated or as
     they were. */
  if (status == PM_SUCCESS)
    deallocate_ranges(cmd, list, ranges, uncertain);
  if (uncertain)
    allow_transfer_error(result, 0);
  stream_free(&cmd->data);
  stream_free(&cmd->meta);
}

/* ZONE APPEND
 * The checks of a Write come first, then the zone start, ZASL and PIREMAP
 * checks. */
static int zasl_bytes(void)
{
  return pm.zasl == 0 ? PM_MDTS_BYTES : 4096 << pm.zasl;
}

static int check_append(const uint32_t *sqe, struct io_cmd *cmd)
{
  uint64_t bytes;
  int piremap = (int)((sqe[12] >> PIREMAP_BIT) & 1);
  int status = check_fields(sqe, cmd);

  if (status != PM_SUCCESS)
    return status;
  if (cmd->slba & (pm_zone_size(cmd->nsid) - 1))
    return field_error(PM_INVALID_FIELD, LOC_SLBA);
  bytes = (uint64_t)cmd->nblk * (uint64_t)(pm.sw.mdts_meta ? cmd->host_data : cmd->data_bytes);
  if (bytes > (uint64_t)zasl_bytes())
    return field_error(PM_INVALID_FIELD, LOC_NLB);
  if (cmd->pi_on && ((cmd->ns->pit == 1 && !piremap) || (cmd->ns->pit == 3 && piremap)))
    return field_error(PM_INVALID_PI, LOC_PIREMAP);
  return PM_SUCCESS;
}

/* An append's blocks as a Write at alba, with the reference tags remapped
 * for PIREMAP on Types 1 and 2. media 0 leaves the image alone, and faults
 * 0 ignores write fault marks, for the outcome before the allocation is
 * known. Sets pm.fail_block and pm.alt_status. */
int pm_append_outcome(const uint32_t *sqe, uint64_t alba, int media, int faults)
{
  struct io_cmd cmd;
  struct io_result result;
  int status;

  /* The zone, ZASL and PIREMAP checks passed at submission. */
  decode(sqe, &cmd);
  status = check_fields(sqe, &cmd);
  if (status != PM_SUCCESS)
    return status;
  cmd.media_slba = alba;
  cmd.no_media = !media;
  cmd.no_faults = !faults;
  cmd.remap = cmd.pi_on && (cmd.ns->pit == 1 || cmd.ns->pit == 2) &&
              ((sqe[12] >> PIREMAP_BIT) & 1);
  cmd.remap_base = cmd.reftag + (alba - cmd.slba);

  result_init(&result);
  status = map_host(&cmd, 0);
  if (status == PM_SUCCESS) {
    do_write(&cmd, &result, 0);
    status = result.status;
  }
  pm.maybe_block = uncertain_block(&cmd) < cmd.nblk ? uncertain_block(&cmd) : -1;
  stream_free(&cmd.data);
  stream_free(&cmd.meta);
  pm.fail_block = result.block;
  pm.alt_status = result.alt_status;
  return status;
}

/* A Zone Append whose NSID names no active zoned namespace goes to
 * firmware. One that passes its checks completes once the backend's
 * allocation is known, so the status here holds only the host side. */
static int zone_append(const uint32_t *sqe, uint32_t *dw0)
{
  struct io_cmd cmd;
  int status;

  if (!nsid_ok(sqe[1]) || !pm.ns[sqe[1]].zoned)
    return pm_fw_command(0, sqe, dw0);
  decode(sqe, &cmd);
  status = check_append(sqe, &cmd);
  if (status != PM_SUCCESS)
    return status;
  status = pm_append_outcome(sqe, cmd.slba, 0, 0);
  pm_zone_submitted(pm.sqid, sqe, status);
  return status;
}

/* A Write or Write Zeroes on a zoned namespace must start at the write
 * pointer. A zone status fails it at block 0 with nothing written, and a
 * failure of its own data may still come first. */
static int zone_write_refused(struct io_cmd *cmd, struct io_result *result)
{
  int code;
  int data_status = PM_SUCCESS;

  if (!cmd->ns->zoned)
    return 0;
  code = pm_zone_write(cmd->nsid, cmd->slba, cmd->nblk);
  if (code == 0)
    return 0;
  if (cmd->opcode == OPC_WRITE && map_host(cmd, 0) == PM_SUCCESS) {
    struct io_result dry;

    cmd->no_media = 1;
    cmd->no_faults = 1;
    result_init(&dry);
    do_write(cmd, &dry, 0);
    data_status = dry.status;
  }
  result->status = pm_zone_status(code);
  result->block = 0;
  if (data_status != PM_SUCCESS)
    result->alt_status = data_status;
  return 1;
}

/* NVM COMMAND SET */
static int flush(const uint32_t *sqe)
{
  if (!nsid_ok(sqe[1]))
    return field_error(PM_INVALID_NAMESPACE, LOC_NSID);
  return PM_SUCCESS;
}

int pm_io_command(const uint32_t *sqe, uint32_t *dw0)
{
  struct io_cmd cmd;
  struct io_result result;
  int status;

  *dw0 = 0;
  decode(sqe, &cmd);
  switch (cmd.opcode) {
  case OPC_FLUSH:
    return flush(sqe);
  case OPC_DSM:
    result_init(&result);
    dataset_management(sqe, &cmd, &result);
    pm.alt_status = result.alt_status;
    return result.status;
  case OPC_ZONE_APPEND:
    return zone_append(sqe, dw0);
  case OPC_WRITE:
  case OPC_READ:
  case OPC_COMPARE:
  case OPC_WRITE_ZEROES:
    break;
  default:
    return pm_fw_command(0, sqe, dw0);
  }

  status = check_fields(sqe, &cmd);
  if (status != PM_SUCCESS)
    return status;

  result_init(&result);
  if ((cmd.opcode == OPC_WRITE || cmd.opcode == OPC_WRITE_ZEROES) &&
      zone_write_refused(&cmd, &result)) {
    stream_free(&cmd.data);
    stream_free(&cmd.meta);
  } else if (cmd.opcode == OPC_WRITE_ZEROES) {
    do_write_zeroes(&cmd, &result);
  } else {
    status = map_host(&cmd, cmd.opcode == OPC_READ);
    if (status != PM_SUCCESS) {
      stream_free(&cmd.data);
      stream_free(&cmd.meta);
      return status;
    }
    if (cmd.opcode == OPC_READ)
      do_read(&cmd, &result);
    else
      do_write(&cmd, &result, cmd.opcode == OPC_COMPARE);
    pm.maybe_block = uncertain_block(&cmd) < cmd.nblk ? uncertain_block(&cmd) : -1;
    stream_free(&cmd.data);
    stream_free(&cmd.meta);
  }

  pm.fail_block = result.block;
  pm.alt_status = result.alt_status;
  return result.status;
}

/* FIRMWARE TRANSFERS
 * Host address of every byte of a forwarded command's data buffer of len
 * bytes, as PRP1 and PRP2 or SGL1 of its entry describe it. The caller frees
 * addr. */
int pm_map_buffer(const uint32_t *sqe, size_t len, int to_host, uint64_t **addr)
{
  struct io_cmd cmd;
  struct pm_sgl_loss loss;
  int status = PM_SUCCESS;

  decode(sqe, &cmd);
  if (!stream_alloc(&cmd.data, len)) {
    fprintf(stderr, "pln_model: out of memory\n");
    abort();
  }
  if (cmd.psdt == 0) {
    prp_walk(&cmd, &cmd.data);
  } else {
    pm_sgl_loss_init(&loss);
    pm_sgl_map_data(cmd.dptr1, cmd.dptr2, to_host, cmd.data.addr, len, &loss);
    if (loss.exact_pos != PM_SGL_NO_LOSS)
      status = loss.exact_status;
  }
  *addr = cmd.data.addr;
  return status;
}
