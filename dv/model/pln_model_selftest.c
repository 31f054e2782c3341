#include <stdio.h>
#include <string.h>

#include "pln_model.h"
#include "pln_model_err.h"

static int passed;
static int failed;

static void expect(const char *name, long long got, long long want)
{
  if (got == want) {
    passed++;
    return;
  }
  failed++;
  printf("FAIL %s: got %llx, expected %llx\n", name, got, want);
}

/* HOST BUFFERS */
#define DATA_BUF 0x100000LL
#define READ_BUF 0x200000LL
#define META_BUF 0x300000LL
#define LIST_BUF 0x400000LL
#define LIST_BUF2 0x480000LL
#define RANGE_BUF 0x500000LL

static void host_fill(long long addr, int len, unsigned seed)
{
  int i;

  for (i = 0; i < len; i++)
    pm_host_write8(addr + i, (int)((seed + (unsigned)i * 7u + ((unsigned)i >> 8)) & 0xff));
}

static int host_equal(long long a, long long b, int len)
{
  int i;

  for (i = 0; i < len; i++)
    if (pm_host_read8(a + i) != pm_host_read8(b + i))
      return 0;
  return 1;
}

static void host_write64(long long addr, long long value)
{
  pm_host_write32(addr, (int)value);
  pm_host_write32(addr + 4, (int)(value >> 32));
}

/* COMMAND BUILDERS */
static void sqe_clear(int *sqe, int opcode, int cid)
{
  memset(sqe, 0, 16 * sizeof(int));
  sqe[0] = opcode | (cid << 16);
}

static void sqe_rw(int *sqe, int opcode, int nsid, long long slba, int nblk, long long prp1,
                   long long prp2)
{
  sqe_clear(sqe, opcode, 1);
  sqe[1] = nsid;
  sqe[6] = (int)prp1;
  sqe[7] = (int)(prp1 >> 32);
  sqe[8] = (int)prp2;
  sqe[9] = (int)(prp2 >> 32);
  sqe[10] = (int)slba;
  sqe[11] = (int)(slba >> 32);
  sqe[12] = nblk - 1;
}

static void sqe_pi(int *sqe, int pract, int prchk, unsigned ilbrt, int lbat, int lbatm)
{
  sqe[12] |= (pract << 29) | (prchk << 26);
  sqe[14] = (int)ilbrt;
  sqe[15] = (int)(((unsigned)lbat & 0xffff) | ((unsigned)lbatm << 16));
}

static int submit(int sqid, const int *sqe, int *dw0)
{
  int status;
  int result;

  pm_submit(sqid, sqe, &status, &result);
  if (dw0)
    *dw0 = result;
  return status;
}

static int io(const int *sqe)
{
  return submit(1, sqe, NULL);
}

static void setup(void)
{
  int sqe[16];

  pm_config(64, 256, 65, 16);
  pm_reset();
  pm_set_ns(1, 1000, 0, 0, 0, 0, 0, 1);

  sqe_clear(sqe, 0x05, 1);
  sqe[6] = 0x10000;
  sqe[10] = 1 | (63 << 16);
  sqe[11] = 1 | 2 | (1 << 16);
  submit(0, sqe, NULL);

  sqe_clear(sqe, 0x01, 2);
  sqe[6] = 0x20000;
  sqe[10] = 1 | (63 << 16);
  sqe[11] = 1 | (1 << 16);
  submit(0, sqe, NULL);
}

/* CRC */
static void test_crc(void)
{
  unsigned char bytes[512];
  int i;

  expect("crc ascii", pm_crc16((const unsigned char *)"123456789", 9), 0xd0db);

  memset(bytes, 0, sizeof(bytes));
  expect("crc zero 32", pm_crc16(bytes, 32), 0x0000);
  expect("crc zero 512", pm_crc16(bytes, 512), 0x0000);

  memset(bytes, 0xff, 32);
  expect("crc ones 32", pm_crc16(bytes, 32), 0xa293);

  for (i = 0; i < 32; i++)
    bytes[i] = (unsigned char)i;
  expect("crc incrementing 32", pm_crc16(bytes, 32), 0x0224);

  for (i = 0; i < 32; i++)
    bytes[i] = (unsigned char)(0xff - i);
  expect("crc decrementing 32", pm_crc16(bytes, 32), 0xa0b7);

  memset(bytes, 0, 32);
  bytes[0] = 0xff;
  bytes[1] = 0xff;
  expect("crc leading ones 32", pm_crc16(bytes, 32), 0x21b8);
}

static long long crc64_of(const unsigned char *bytes, int len)
{
  long long crc = pm_crc64_start();
  int i;

  for (i = 0; i < len; i++)
    crc = pm_crc64_byte(crc, bytes[i]);
  return pm_crc64_final(crc);
}

static void test_crc64(void)
{
  static unsigned char bytes[4096];
  int i;

  expect("crc64 start", pm_crc64_start(), (long long)0xffffffffffffffffull);
  expect("crc64 ascii", crc64_of((const unsigned char *)"123456789", 9),
         (long long)0xae8b14860a799888ull);

  memset(bytes, 0, sizeof(bytes));
  expect("crc64 zero 4096", crc64_of(bytes, 4096), (long long)0x6482d367eb22b64eull);

  memset(bytes, 0xff, sizeof(bytes));
  expect("crc64 ones 4096", crc64_of(bytes, 4096), (long long)0xc0ddba7302eca3acull);

  for (i = 0; i < 4096; i++)
    bytes[i] = (unsigned char)i;
  expect("crc64 incrementing 4096", crc64_of(bytes, 4096), (long long)0x3e729f5f6750449cull);

  for (i = 0; i < 4096; i++)
    bytes[i] = (unsigned char)(0xff - i);
  expect("crc64 decrementing 4096", crc64_of(bytes, 4096), (long long)0x9a2df64b8e9e517eull);
}

/* ADMIN */
static void test_queues(void)
{
  int sqe[16];

  setup();
  expect("cq 1 exists", pm_cq_exists(1), 1);
  expect("cq 1 vector", pm_vector_of_cq(1), 1);
  expect("cq 1 ien", pm_cq_ien(1), 1);
  expect("cq 1 size", pm_cq_size(1), 64);
  expect("sq 1 cq", pm_cq_of_sq(1), 1);

  sqe_clear(sqe, 0x05, 3);
  sqe[6] = 0x30000;
  sqe[10] = 1 | (15 << 16);
  sqe[11] = 1;
  expect("create cq existing", submit(0, sqe, NULL), 0x4101);
  sqe[10] = 65 | (15 << 16);
  expect("create cq above NumIoq", submit(0, sqe, NULL), 0x4101);
  sqe[10] = 0 | (15 << 16);
  expect("create cq 0", submit(0, sqe, NULL), 0x4101);
  sqe[10] = 2 | (4096 << 16);
  expect("create cq size 4097", submit(0, sqe, NULL), 0x4102);
  sqe[10] = 2;
  expect("create cq size 1", submit(0, sqe, NULL), 0x4102);
  sqe[10] = 2 | (15 << 16);
  sqe[11] = 0;
  expect("create cq pc 0", submit(0, sqe, NULL), 0x4002);
  sqe[11] = 1;
  sqe[6] = 0x30800;
  expect("create cq unaligned", submit(0, sqe, NULL), 0x4002);
  sqe[6] = 0x30000;
  sqe[11] = 1 | (65 << 16);
  expect("create cq vector 65", submit(0, sqe, NULL), 0x4108);
  sqe[11] = 1 | (64 << 16);
  expect("create cq vector 64", submit(0, sqe, NULL), 0x0000);
  expect("cq 2 ien off", pm_cq_ien(2), 0);

  sqe_clear(sqe, 0x01, 4);
  sqe[6] = 0x40000;
  sqe[10] = 3 | (15 << 16);
  sqe[11] = 1 | (5 << 16);
  expect("create sq missing cq", submit(0, sqe, NULL), 0x4100);
  sqe[11] = 0 | (5 << 16);
  expect("create sq pc before cq", submit(0, sqe, NULL), 0x4002);
  sqe[11] = 1 | (2 << 16);
  expect("create sq", submit(0, sqe, NULL), 0x0000);

  sqe_clear(sqe, 0x04, 5);
  sqe[10] = 2;
  expect("delete cq in use", submit(0, sqe, NULL), 0x410c);
  sqe_clear(sqe, 0x00, 6);
  sqe[10] = 3;
  expect("delete sq", submit(0, sqe, NULL), 0x0000);
  expect("delete sq again", submit(0, sqe, NULL), 0x4101);
  sqe_clear(sqe, 0x04, 7);
  sqe[10] = 2;
  expect("delete cq", submit(0, sqe, NULL), 0x0000);
  expect("cq 2 gone", pm_cq_exists(2), 0);

  pm_controller_reset();
  expect("reset deletes sq", pm_sq_exists(1), 0);
  expect("reset deletes cq", pm_cq_exists(1), 0);
  expect("reset keeps admin", pm_cq_ien(0), 1);
}

static void test_features(void)
{
  int sqe[16];
  int dw0 = 0;

  setup();
  sqe_clear(sqe, 0x09, 1);
  sqe[10] = 0x07;
  sqe[11] = 0x00030003;
  expect("set queues", submit(0, sqe, &dw0), 0);
  expect("set queues dw0", dw0, 0x003f003f);
  sqe[11] = 0x0003ffff;
  expect("set queues ffff", submit(0, sqe, NULL), 0x4002);

  sqe[10] = (int)(0x08 | (1u << 31));
  sqe[11] = 0x0105;
  expect("set coalescing saved", submit(0, sqe, NULL), 0x410d);
  sqe[10] = 0x08;
  expect("set coalescing", submit(0, sqe, NULL), 0);

  sqe[10] = 0x09;
  sqe[11] = 0 | (1 << 16);
  expect("set cd on vector 0", submit(0, sqe, NULL), 0x4002);
  sqe[11] = 65;
  expect("set ivc vector 65", submit(0, sqe, NULL), 0x4002);
  sqe[11] = 7 | (1 << 16);
  expect("set ivc", submit(0, sqe, NULL), 0);

  sqe_clear(sqe, 0x0a, 2);
  sqe[10] = 0x09;
  sqe[11] = 7;
  expect("get ivc", submit(0, sqe, &dw0), 0);
  expect("get ivc dw0", dw0, 0x10007);
  sqe[10] = 0x08;
  expect("get coalescing", submit(0, sqe, &dw0), 0);
  expect("get coalescing dw0", dw0, 0x0105);
  sqe[10] = 0x08 | (1 << 8);
  expect("get default to firmware", submit(0, sqe, NULL), 0x4002);
  sqe[10] = 0x02;
  expect("get power to firmware", submit(0, sqe, NULL), 0x4002);

  sqe_clear(sqe, 0x06, 3);
  expect("identify to firmware", submit(0, sqe, NULL), 0x400b);
  sqe_clear(sqe, 0x06, 0);
  sqe[6] = 0x70000;
  sqe[10] = 1;
  expect("identify controller", submit(0, sqe, NULL), 0);
  expect("identify mdts", pm_host_read8(0x70000 + 77), 5);
  expect("identify acl", pm_host_read8(0x70000 + 258), 3);
  expect("identify aerl", pm_host_read8(0x70000 + 259), 3);
  sqe[10] = 4;
  expect("identify cns 04h", submit(0, sqe, NULL), 0x4002);
  sqe_clear(sqe, 0x02, -1);
  sqe[10] = 0x02 | (127 << 16);
  expect("log page 02h", submit(0, sqe, NULL), 0x4109);
  sqe_clear(sqe, 0xc0, 0);
  expect("vendor admin opcode", submit(0, sqe, NULL), 0x4001);
  sqe_clear(sqe, 0x0c, 4);
  expect("aer outstanding", submit(0, sqe, NULL), PM_NO_COMPLETION);
  sqe_clear(sqe, 0x08, 5);
  expect("abort", submit(0, sqe, &dw0), 0);
  expect("abort not aborted", dw0, 1);

  pm_controller_reset();
  expect("reset coalescing", pm_feature_value(0x08, 0), 0);
  expect("reset vector config", pm_feature_value(0x09, 7), 7);
}

/* I/O FIELD CHECKS */
static void test_io_checks(void)
{
  int sqe[16];

  setup();
  pm_set_ns(2, 100, 1, 0, 0, 0, 0, 0);

  sqe_rw(sqe, 0x02, 1, 0, 1, READ_BUF, 0);
  sqe[0] |= 1 << 8;
  sqe[1] = 0;
  expect("fuse before nsid", io(sqe), 0x4002);
  sqe[0] &= ~(3 << 8);
  expect("nsid 0", io(sqe), 0x400b);
  sqe[1] = 2;
  expect("nsid inactive", io(sqe), 0x400b);
  sqe[1] = 17;
  expect("nsid 17", io(sqe), 0x400b);
  sqe[1] = 1;
  sqe[0] |= 3 << 14;
  expect("psdt 11b", io(sqe), 0x4002);
  sqe[0] &= ~(3 << 14);
  sqe[0] |= 1 << 14;
  pm_feature("sgl", 0);
  expect("sgl off", io(sqe), 0x4002);
  pm_feature("sgl", 1);
  sqe[0] &= ~(3 << 14);
  sqe[6] = (int)READ_BUF + 2;
  sqe[10] = 1000;
  expect("prp1 offset before lba", io(sqe), 0x4013);
  sqe[6] = (int)READ_BUF + 4;
  expect("lba 1000", io(sqe), 0x4080);
  sqe[10] = 999;
  expect("lba 999", io(sqe), 0);
  sqe[10] = 999;
  sqe[12] = 1;
  expect("lba 999 two blocks", io(sqe), 0x4080);
  sqe[10] = -1;
  sqe[11] = -1;
  expect("lba wraps", io(sqe), 0x4080);

  sqe_rw(sqe, 0x02, 1, 0, 257, READ_BUF, LIST_BUF);
  expect("mdts 257", io(sqe), 0x4002);
  sqe_rw(sqe, 0x08, 1, 0, 1000, 0, 0);
  sqe[0] |= 3 << 14;
  sqe[6] = 3;
  expect("write zeroes no mdts psdt prp", io(sqe), 0);

  sqe_clear(sqe, 0x00, 1);
  sqe[1] = 1;
  expect("flush", io(sqe), 0);
  sqe[0] |= 1 << 8;
  expect("flush ignores fuse", io(sqe), 0);
  sqe[1] = -1;
  expect("flush all ns", io(sqe), 0x400b);
  sqe_clear(sqe, 0x83, 1);
  expect("vendor io opcode", io(sqe), 0x4001);
  sqe_clear(sqe, 0x04, 1);
  expect("unknown opcode", io(sqe), 0x4001);
}

/* DATA PATH */
static void test_prp(void)
{
  int sqe[16];

  setup();
  pm_set_ns(1, 1000, 1, 0, 0, 0, 0, 1);

  /* PRP1 with an offset, PRP2 as the second page. */
  host_fill(DATA_BUF + 0x200, 4096, 11);
  sqe_rw(sqe, 0x01, 1, 5, 1, DATA_BUF + 0x200, DATA_BUF + 0x3000);
  host_fill(DATA_BUF + 0x3000, 0x200, 0);
  {
    int i;

    for (i = 0; i < 0x200; i++)
      pm_host_write8(DATA_BUF + 0x3000 + i, pm_host_read8(DATA_BUF + 0x1000 + i));
  }
  expect("write two pages", io(sqe), 0);
  expect("media first byte", pm_media_read32(1, 5, 0), pm_host_read32(DATA_BUF + 0x200));
  expect("media after page", pm_media_read32(1, 5, 0xe00), pm_host_read32(DATA_BUF + 0x3000));
  expect("media written", pm_media_written(1, 5), 1);
  expect("media not written", pm_media_written(1, 6), 0);

  /* A list with one entry before the page end and one chained page. */
  host_fill(DATA_BUF, 4 * 4096, 3);
  host_write64(LIST_BUF + 4080, DATA_BUF + 0x1000);
  host_write64(LIST_BUF + 4088, LIST_BUF2);
  host_write64(LIST_BUF2, DATA_BUF + 0x2000);
  host_write64(LIST_BUF2 + 8, DATA_BUF + 0x3000 + 0x123);
  sqe_rw(sqe, 0x01, 1, 10, 4, DATA_BUF, LIST_BUF + 4080);
  expect("write chained list", io(sqe), 0);
  expect("chained block 3", pm_media_read32(1, 13, 100), pm_host_read32(DATA_BUF + 0x3000 + 100));

  sqe_rw(sqe, 0x02, 1, 10, 4, READ_BUF, LIST_BUF + 4080);
  host_write64(LIST_BUF + 4080, READ_BUF + 0x1000);
  host_write64(LIST_BUF2, READ_BUF + 0x2000);
  host_write64(LIST_BUF2 + 8, READ_BUF + 0x3000);
  expect("read chained list", io(sqe), 0);
  expect("read back", host_equal(DATA_BUF, READ_BUF, 4 * 4096), 1);
}

static void test_metadata(void)
{
  int sqe[16];

  setup();

  /* Extended LBAs: 520-byte host blocks. */
  pm_set_ns(1, 1000, 0, 8, 1, 0, 0, 1);
  host_fill(DATA_BUF, 2 * 520, 5);
  sqe_rw(sqe, 0x01, 1, 0, 2, DATA_BUF, 0);
  expect("write ext", io(sqe), 0);
  expect("ext block 1 meta", pm_media_read32(1, 1, 512), pm_host_read32(DATA_BUF + 520 + 512));
  sqe_rw(sqe, 0x02, 1, 0, 2, READ_BUF, 0);
  expect("read ext", io(sqe), 0);
  expect("read ext back", host_equal(DATA_BUF, READ_BUF, 1040), 1);

  /* Separate buffer: 16 bytes a block at MPTR. */
  pm_set_ns(1, 1000, 0, 16, 0, 0, 0, 1);
  host_fill(DATA_BUF, 1024, 9);
  host_fill(META_BUF, 32, 77);
  sqe_rw(sqe, 0x01, 1, 20, 2, DATA_BUF, 0);
  sqe[4] = (int)META_BUF;
  expect("write separate", io(sqe), 0);
  expect("separate block 1 data", pm_media_read32(1, 21, 0), pm_host_read32(DATA_BUF + 512));
  expect("separate block 1 meta", pm_media_read32(1, 21, 524), pm_host_read32(META_BUF + 28));
}

static void set_pi(unsigned char *pi, unsigned guard, unsigned apptag, unsigned reftag)
{
  pi[0] = (unsigned char)(guard >> 8);
  pi[1] = (unsigned char)guard;
  pi[2] = (unsigned char)(apptag >> 8);
  pi[3] = (unsigned char)apptag;
  pi[4] = (unsigned char)(reftag >> 24);
  pi[5] = (unsigned char)(reftag >> 16);
  pi[6] = (unsigned char)(reftag >> 8);
  pi[7] = (unsigned char)reftag;
}

static void host_write_bytes(long long addr, const unsigned char *bytes, int len)
{
  int i;

  for (i = 0; i < len; i++)
    pm_host_write8(addr + i, bytes[i]);
}

static unsigned media_byte(int nsid, long long lba, int offset)
{
  return (unsigned)pm_media_read32(nsid, lba, offset & ~3) >> (8 * (offset & 3)) & 0xff;
}

static unsigned media_be32(int nsid, long long lba, int offset)
{
  return media_byte(nsid, lba, offset) << 24 | media_byte(nsid, lba, offset + 1) << 16 |
         media_byte(nsid, lba, offset + 2) << 8 | media_byte(nsid, lba, offset + 3);
}

static void test_protection(void)
{
  unsigned char block[520];
  int sqe[16];
  int i;

  setup();

  /* Type 1, 8-byte PI: insert on write, check and strip on read. */
  pm_set_ns(1, 1000, 0, 8, 1, 1, 0, 1);
  host_fill(DATA_BUF, 2 * 512, 21);
  sqe_rw(sqe, 0x01, 1, 100, 2, DATA_BUF, 0);
  sqe_pi(sqe, 1, 7, 100, 0x1234, 0xffff);
  expect("insert", io(sqe), 0);
  for (i = 0; i < 512; i++)
    block[i] = (unsigned char)pm_host_read8(DATA_BUF + 512 + i);
  expect("insert guard", media_be32(1, 101, 512) >> 16, pm_crc16(block, 512));
  expect("insert apptag", media_be32(1, 101, 512) & 0xffff, 0x1234);
  expect("insert reftag", media_be32(1, 101, 516), 101);

  sqe_rw(sqe, 0x02, 1, 100, 2, READ_BUF, 0);
  sqe_pi(sqe, 1, 7, 100, 0x1234, 0xffff);
  expect("strip", io(sqe), 0);
  expect("strip data", host_equal(DATA_BUF, READ_BUF, 1024), 1);

  sqe_pi(sqe, 0, 0, 0, 0, 0);
  sqe_pi(sqe, 1, 7, 101, 0x1234, 0xffff);
  expect("ilbrt mismatch", io(sqe), 0x4181);
  sqe[12] &= 0xffff;
  sqe_pi(sqe, 1, 6, 101, 0x1234, 0xffff);
  expect("ilbrt unchecked", io(sqe), 0);

  sqe[12] &= 0xffff;
  sqe_pi(sqe, 1, 7, 100, 0x1235, 0x00ff);
  expect("apptag mask", io(sqe), 0x0283);
  expect("apptag block", pm_last_fail_block(), 0);
  sqe[12] &= 0xffff;
  sqe_pi(sqe, 1, 7, 100, 0x1235, 0xff00);
  expect("apptag masked out", io(sqe), 0);

  /* Block 1 carries a bad reference tag and block 0 a bad guard. */
  pm_media_write32(1, 101, 516, 0x07000000);
  sqe[12] &= 0xffff;
  sqe_pi(sqe, 1, 1, 100, 0, 0);
  expect("reftag", io(sqe), 0x0284);
  expect("reftag block", pm_last_fail_block(), 1);
  pm_media_write32(1, 100, 0, pm_media_read32(1, 100, 0) ^ 1);
  sqe[12] &= 0xffff;
  sqe_pi(sqe, 1, 7, 100, 0x1234, 0xffff);
  expect("first block wins", io(sqe), 0x0282);
  expect("first block", pm_last_fail_block(), 0);
  expect("failed read still delivers", pm_host_dontcare(READ_BUF + 600), 0);

  /* Application tag FFFFh turns the checks off for type 1. */
  pm_media_write32(1, 100, 512, (int)0xffff0000u);
  sqe[12] &= 0xffff;
  sqe_pi(sqe, 1, 7, 100, 0x1234, 0xffff);
  expect("escape", io(sqe), 0x0284);
  expect("escape skips block 0", pm_last_fail_block(), 1);

  /* Write with PRACT 0 checks the host PI. */
  pm_set_ns(1, 1000, 0, 8, 1, 2, 0, 1);
  for (i = 0; i < 512; i++)
    block[i] = (unsigned char)i;
  set_pi(block + 512, pm_crc16(block, 512), 0x55aa, 7);
  host_write_bytes(DATA_BUF, block, 520);
  set_pi(block + 512, pm_crc16(block, 512), 0x55aa, 9);
  host_write_bytes(DATA_BUF + 520, block, 520);
  sqe_rw(sqe, 0x01, 1, 200, 2, DATA_BUF, 0);
  sqe_pi(sqe, 0, 7, 7, 0x55aa, 0xffff);
  expect("type 2 reftag sequence", io(sqe), 0x0284);
  expect("written before failure", pm_media_written(1, 200), 1);
  expect("failed block not written", pm_media_written(1, 201), 0);

  /* Type 3: the reference tag does not count up. */
  pm_set_ns(1, 1000, 0, 8, 1, 3, 0, 1);
  set_pi(block + 512, pm_crc16(block, 512), 0x55aa, 7);
  host_write_bytes(DATA_BUF + 520, block, 520);
  sqe_rw(sqe, 0x01, 1, 300, 2, DATA_BUF, 0);
  sqe_pi(sqe, 0, 7, 7, 0x55aa, 0xffff);
  expect("type 3 reftag fixed", io(sqe), 0);

  /* PI last in 16 bytes of metadata: the guard covers the first 8. */
  pm_set_ns(1, 1000, 0, 16, 1, 1, 0, 1);
  host_fill(DATA_BUF, 528, 40);
  sqe_rw(sqe, 0x01, 1, 400, 1, DATA_BUF, 0);
  sqe_pi(sqe, 1, 0, 400, 0x0102, 0);
  expect("overwrite", io(sqe), 0);
  {
    unsigned char full[520];

    for (i = 0; i < 520; i++)
      full[i] = (unsigned char)pm_host_read8(DATA_BUF + i);
    expect("guard covers metadata", media_be32(1, 400, 520) >> 16, pm_crc16(full, 520));
  }
  expect("overwrite keeps metadata", pm_media_read32(1, 400, 512), pm_host_read32(DATA_BUF + 512));
  expect("overwrite reftag", media_be32(1, 400, 524), 400);

  /* PI first: the guard covers the data only. */
  pm_set_ns(1, 1000, 0, 16, 1, 1, 1, 1);
  sqe_rw(sqe, 0x01, 1, 401, 1, DATA_BUF, 0);
  sqe_pi(sqe, 1, 0, 401, 0x0102, 0);
  expect("overwrite first", io(sqe), 0);
  for (i = 0; i < 512; i++)
    block[i] = (unsigned char)pm_host_read8(DATA_BUF + i);
  expect("guard of data", media_be32(1, 401, 512) >> 16, pm_crc16(block, 512));
  expect("pi first keeps tail", pm_media_read32(1, 401, 520), pm_host_read32(DATA_BUF + 520));

  /* Write Zeroes with PRACT generates PI over zero data. */
  pm_set_ns(1, 1000, 0, 8, 0, 1, 0, 1);
  sqe_rw(sqe, 0x08, 1, 500, 3, 0, 0);
  sqe_pi(sqe, 1, 0, 500, 0xbeef, 0);
  expect("write zeroes", io(sqe), 0);
  expect("zeroes guard and tag", media_be32(1, 502, 512), 0x0000beef);
  expect("zeroes reftag", media_be32(1, 502, 516), 502);
}

static void test_protection_more(void)
{
  unsigned char block[520];
  int sqe[16];
  int i;

  setup();
  pm_set_ns(1, 1000, 0, 8, 1, 1, 0, 1);
  for (i = 0; i < 512; i++)
    block[i] = (unsigned char)(i * 3);
  set_pi(block + 512, pm_crc16(block, 512), 0x0001, 10);
  host_write_bytes(DATA_BUF, block, 520);
  sqe_rw(sqe, 0x01, 1, 10, 1, DATA_BUF, 0);
  sqe_pi(sqe, 0, 7, 10, 0x0001, 0xffff);
  expect("pass through", io(sqe), 0);

  /* Compare: a block that differs and also fails its guard goes to the
     backend flagged, so it is never compared. */
  pm_host_write8(DATA_BUF + 5, pm_host_read8(DATA_BUF + 5) ^ 0x80);
  sqe_rw(sqe, 0x05, 1, 10, 1, DATA_BUF, 0);
  sqe_pi(sqe, 0, 7, 10, 0x0001, 0xffff);
  expect("compare flagged block", io(sqe), 0x0282);
  expect("compare flagged block alt", pm_alt_status(), PM_NO_ALT);
  pm_host_write8(DATA_BUF + 5, pm_host_read8(DATA_BUF + 5) ^ 0x80);
  expect("compare same", io(sqe), 0);

  /* Compare with PRACT 1: the inserted PI takes part. */
  sqe_rw(sqe, 0x05, 1, 10, 1, DATA_BUF, 0);
  sqe_pi(sqe, 1, 0, 10, 0x0001, 0);
  expect("compare inserted", io(sqe), 0);
  sqe[15] = 2;
  expect("compare inserted apptag", io(sqe), 0x0285);

  /* Write Zeroes without PRACT zeroes the PI too. */
  pm_media_write32(1, 10, 512, -1);
  sqe_rw(sqe, 0x08, 1, 10, 1, 0, 0);
  expect("zeroes plain", io(sqe), 0);
  expect("zeroes pi", pm_media_read32(1, 10, 516), 0);

  /* Strip with a separate buffer leaves MPTR alone. */
  pm_set_ns(1, 1000, 0, 8, 0, 1, 0, 1);
  pm_host_write32(META_BUF, 0x5a5a5a5a);
  sqe_rw(sqe, 0x01, 1, 20, 1, DATA_BUF, 0);
  sqe[4] = (int)META_BUF;
  sqe_pi(sqe, 1, 0, 20, 0, 0);
  expect("insert separate", io(sqe), 0);
  sqe_rw(sqe, 0x02, 1, 20, 1, READ_BUF, 0);
  sqe[4] = (int)META_BUF;
  sqe_pi(sqe, 1, 7, 20, 0, 0);
  expect("strip separate", io(sqe), 0);
  expect("mptr untouched", pm_host_read32(META_BUF), 0x5a5a5a5a);
  sqe_pi(sqe, 0, 0, 0, 0, 0);
  sqe[12] &= 0xffff;
  sqe_pi(sqe, 0, 7, 20, 0, 0);
  expect("read separate", io(sqe), 0);
  expect("mptr reftag", pm_host_read32(META_BUF + 4), 0x14000000);
  pm_host_err_window(META_BUF + 4, 4, 1);
  expect("metadata window", io(sqe), 0x0004);
  pm_host_err_window(META_BUF + 4, 4, 0);
}

static void test_small_build(void)
{
  int sqe[16];
  int dw0 = 0;

  pm_config(8, 32, 9, 4);
  pm_reset();
  sqe_clear(sqe, 0x05, 1);
  sqe[6] = 0x10000;
  sqe[10] = 9 | (15 << 16);
  sqe[11] = 1;
  expect("small qid 9", submit(0, sqe, NULL), 0x4101);
  sqe[10] = 8 | (15 << 16);
  sqe[11] = 1 | (9 << 16);
  expect("small vector 9", submit(0, sqe, NULL), 0x4108);
  sqe[11] = 1 | (8 << 16);
  expect("small cq 8", submit(0, sqe, NULL), 0);
  sqe_clear(sqe, 0x0a, 2);
  sqe[10] = 0x07;
  expect("small queues", submit(0, sqe, &dw0), 0);
  expect("small queues dw0", dw0, 0x00070007);
  pm_set_ns(5, 100, 0, 0, 0, 0, 0, 1);
  sqe_rw(sqe, 0x02, 5, 0, 1, READ_BUF, 0);
  expect("small nsid 5", io(sqe), 0x400b);
  pm_config(64, 256, 65, 16);
}

static void test_media_errors(void)
{
  int sqe[16];

  setup();
  pm_set_ns(1, 1000, 0, 0, 0, 0, 0, 1);
  host_fill(DATA_BUF, 4096, 1);

  sqe_rw(sqe, 0x01, 1, 0, 4, DATA_BUF, 0);
  expect("write", io(sqe), 0);

  pm_media_error(1, 2, PM_MEDIA_UNRECOVERED);
  sqe_rw(sqe, 0x02, 1, 0, 4, READ_BUF, 0);
  expect("unrecovered", io(sqe), 0x0281);
  expect("unrecovered block", pm_last_fail_block(), 2);
  expect("bad block dont care", pm_host_dontcare(READ_BUF + 1024), 1);
  expect("later block delivered", pm_host_dontcare(READ_BUF + 1536), 0);
  expect("later block data", pm_host_read32(READ_BUF + 1536), pm_host_read32(DATA_BUF + 1536));

  sqe_rw(sqe, 0x05, 1, 0, 4, DATA_BUF, 0);
  expect("compare unrecovered", io(sqe), 0x0281);
  pm_media_error(1, 2, PM_MEDIA_OK);
  expect("compare equal", io(sqe), 0);
  pm_host_write8(DATA_BUF + 1600, pm_host_read8(DATA_BUF + 1600) ^ 0x10);
  expect("compare failure", io(sqe), 0x0285);
  expect("compare block", pm_last_fail_block(), 3);

  pm_media_error(1, 11, PM_MEDIA_WRITE_FAULT);
  sqe_rw(sqe, 0x01, 1, 10, 4, DATA_BUF, 0);
  expect("write fault", io(sqe), 0x0280);
  expect("before fault written", pm_media_dontcare(1, 10, 0), 0);
  expect("fault block dont care", pm_media_dontcare(1, 11, 0), 1);
  expect("after fault dont care", pm_media_dontcare(1, 13, 511), 1);

  sqe_rw(sqe, 0x08, 1, 10, 4, 0, 0);
  pm_media_clear_dontcare();
  expect("write zeroes fault", io(sqe), 0x0280);
  expect("zeroes before fault", pm_media_read32(1, 10, 0), 0);
}

static void test_transfer_errors(void)
{
  int sqe[16];

  setup();
  pm_set_ns(1, 1000, 0, 0, 0, 0, 0, 1);
  host_fill(DATA_BUF, 4096, 2);

  pm_host_err_window(DATA_BUF + 1030, 2, 1);
  sqe_rw(sqe, 0x01, 1, 0, 4, DATA_BUF, 0);
  expect("write data error", io(sqe), 0x0004);
  expect("write data error block", pm_last_fail_block(), 2);
  expect("blocks before written", pm_media_written(1, 1), 1);
  expect("failed block unchanged", pm_media_written(1, 2), 0);
  pm_host_err_window(DATA_BUF + 1030, 2, 0);

  pm_host_err_window(READ_BUF + 600, 1, 1);
  sqe_rw(sqe, 0x02, 1, 0, 2, READ_BUF, 0);
  expect("read data error", io(sqe), 0x0004);
  expect("read error block dont care", pm_host_dontcare(READ_BUF + 512), 1);
  expect("read block 0 delivered", pm_host_dontcare(READ_BUF + 0), 0);
  pm_host_err_window(READ_BUF + 600, 1, 0);
  pm_host_clear_dontcare();

  /* Bursts end on a beat boundary, so the window at the start of block 1
     also fails the read of block 0 in 520-byte extended blocks. */
  pm_set_ns(1, 1000, 0, 8, 1, 0, 0, 1);
  host_fill(DATA_BUF, 3 * 520, 4);
  pm_host_err_window(DATA_BUF + 520, 4, 1);
  sqe_rw(sqe, 0x01, 1, 30, 3, DATA_BUF, 0);
  expect("beat tail", io(sqe), 0x0004);
  expect("beat tail block", pm_last_fail_block(), 0);
  expect("beat tail media", pm_media_written(1, 30), 0);
  pm_host_err_window(DATA_BUF + 520, 4, 0);

  /* A window below an unaligned PRP1 in the same beat may be touched. */
  pm_host_err_window(DATA_BUF, 4, 1);
  sqe_rw(sqe, 0x01, 1, 30, 3, DATA_BUF + 4, 0);
  expect("beat head", io(sqe), 0);
  expect("beat head alt", pm_alt_status(), 0x0004);
  expect("beat head media", pm_media_dontcare(1, 32, 0), 1);
  pm_host_err_window(DATA_BUF, 4, 0);
  pm_media_clear_dontcare();

  /* A failing list entry for the third page of a write. */
  pm_set_ns(1, 1000, 1, 0, 0, 0, 0, 1);
  host_write64(LIST_BUF, DATA_BUF + 0x1000);
  host_write64(LIST_BUF + 8, DATA_BUF + 0x2000);
  pm_host_err_window(LIST_BUF + 8, 8, 1);
  sqe_rw(sqe, 0x01, 1, 50, 3, DATA_BUF, LIST_BUF);
  expect("list error", io(sqe), 0x0004);
  expect("list error shares a beat", pm_last_fail_block(), 1);
  expect("list error media before", pm_media_written(1, 50), 1);
  expect("list error media", pm_media_written(1, 51), 0);
  pm_host_err_window(LIST_BUF + 8, 8, 0);

  /* An entry in the second beat: block 3 fails, blocks 1 and 2 may. */
  host_write64(LIST_BUF + 16, DATA_BUF + 0x3000);
  host_write64(LIST_BUF + 24, DATA_BUF + 0x4000);
  pm_host_err_window(LIST_BUF + 16, 8, 1);
  sqe_rw(sqe, 0x01, 1, 60, 5, DATA_BUF, LIST_BUF);
  expect("list beat 1", io(sqe), 0x0004);
  expect("list beat 1 block", pm_last_fail_block(), 3);
  expect("list beat 1 block 0", pm_media_dontcare(1, 60, 0), 0);
  expect("list beat 1 block 2", pm_media_dontcare(1, 62, 0), 1);
  expect("list beat 1 block 3", pm_media_written(1, 63), 0);
  pm_host_err_window(LIST_BUF + 16, 8, 0);
  pm_media_clear_dontcare();

  /* A list that starts at qword 5 may be read from qword 4 in one 64-byte
     read, so an error on entry 4 may fail block 1 as well as block 4. */
  for (int entry = 0; entry < 5; entry++)
    host_write64(LIST_BUF + 0x28 + 8 * entry, DATA_BUF + 0x1000 * (entry + 1));
  pm_host_err_window(LIST_BUF + 0x48, 8, 1);
  sqe_rw(sqe, 0x01, 1, 70, 6, DATA_BUF, LIST_BUF + 0x28);
  expect("list offset", io(sqe), 0x0004);
  expect("list offset block", pm_last_fail_block(), 4);
  expect("list offset block 0", pm_media_dontcare(1, 70, 0), 0);
  expect("list offset block 1", pm_media_dontcare(1, 71, 0), 1);
  expect("list offset block 4", pm_media_written(1, 74), 0);
  pm_host_err_window(LIST_BUF + 0x48, 8, 0);
  pm_media_clear_dontcare();
  sqe_rw(sqe, 0x01, 1, 50, 3, DATA_BUF, LIST_BUF);

  /* An error on an unused entry in the last 64-byte group may or may not be seen. */
  pm_host_err_window(LIST_BUF + 32, 8, 1);
  expect("prefetch", io(sqe), 0);
  expect("prefetch alt", pm_alt_status(), 0x0004);
  expect("prefetch media", pm_media_dontcare(1, 51, 0), 1);
  expect("prefetch block 0", pm_media_dontcare(1, 50, 0), 0);

  /* The same on a read leaves the whole buffer undefined. */
  sqe_rw(sqe, 0x02, 1, 50, 3, READ_BUF, LIST_BUF);
  host_write64(LIST_BUF, READ_BUF + 0x1000);
  host_write64(LIST_BUF + 8, READ_BUF + 0x2000);
  expect("prefetch read", io(sqe), 0);
  expect("prefetch read alt", pm_alt_status(), 0x0004);
  expect("prefetch read host", pm_host_dontcare(READ_BUF + 5), 1);
  pm_host_err_window(LIST_BUF + 32, 8, 0);
  pm_host_clear_dontcare();
  expect("no alt", io(sqe), 0);
  expect("no alt value", pm_alt_status(), PM_NO_ALT);
}

static void test_sgl(void)
{
  int sqe[16];

  setup();
  pm_set_ns(1, 1000, 0, 0, 0, 0, 0, 1);
  pm_feature("sgl", 1);
  host_fill(DATA_BUF, 2048, 8);

  /* One data block descriptor in the command. */
  sqe_rw(sqe, 0x01, 1, 0, 2, DATA_BUF + 3, 0);
  sqe[0] |= 1 << 14;
  sqe[8] = 1024;
  sqe[9] = 0x00 << 24;
  expect("sgl data block", io(sqe), 0);
  expect("sgl byte offset", pm_media_read32(1, 0, 0), pm_host_read32(DATA_BUF + 3));
  sqe[8] = 1000;
  expect("sgl short", io(sqe), 0x400f);

  /* A last segment of two data blocks and a bit bucket on a read. */
  host_write64(LIST_BUF, READ_BUF);
  pm_host_write32(LIST_BUF + 8, 100);
  pm_host_write32(LIST_BUF + 12, 0);
  host_write64(LIST_BUF + 16, 0);
  pm_host_write32(LIST_BUF + 24, 412);
  pm_host_write32(LIST_BUF + 28, 0x10 << 24);
  host_write64(LIST_BUF + 32, READ_BUF + 0x1000);
  pm_host_write32(LIST_BUF + 40, 512);
  pm_host_write32(LIST_BUF + 44, 0);
  sqe_rw(sqe, 0x02, 1, 0, 2, LIST_BUF, 0);
  sqe[0] |= 1 << 14;
  sqe[8] = 48;
  sqe[9] = 0x30 << 24;
  expect("sgl last segment", io(sqe), 0);
  expect("sgl first piece", pm_host_read32(READ_BUF + 96), pm_host_read32(DATA_BUF + 3 + 96));
  expect("sgl after bucket", pm_host_read32(READ_BUF + 0x1000), pm_host_read32(DATA_BUF + 3 + 512));

  sqe_rw(sqe, 0x01, 1, 0, 2, LIST_BUF, 0);
  sqe[0] |= 1 << 14;
  sqe[8] = 48;
  sqe[9] = 0x30 << 24;
  expect("sgl bucket on write", io(sqe), 0x4011);

  /* A segment whose last descriptor chains to a last segment. */
  host_write64(LIST_BUF2, DATA_BUF);
  pm_host_write32(LIST_BUF2 + 8, 600);
  pm_host_write32(LIST_BUF2 + 12, 0);
  host_write64(LIST_BUF2 + 16, LIST_BUF2 + 0x100);
  pm_host_write32(LIST_BUF2 + 24, 16);
  pm_host_write32(LIST_BUF2 + 28, 0x30 << 24);
  host_write64(LIST_BUF2 + 0x100, DATA_BUF + 0x1000);
  pm_host_write32(LIST_BUF2 + 0x108, 424);
  pm_host_write32(LIST_BUF2 + 0x10c, 0);
  host_fill(DATA_BUF + 0x1000, 424, 99);
  sqe_rw(sqe, 0x01, 1, 40, 2, LIST_BUF2, 0);
  sqe[0] |= 1 << 14;
  sqe[8] = 32;
  sqe[9] = 0x20 << 24;
  expect("sgl segment chain", io(sqe), 0);
  expect("sgl chain tail", pm_media_read32(1, 41, 88), pm_host_read32(DATA_BUF + 0x1000));

  pm_host_write32(LIST_BUF2 + 0x10c, 0x20 << 24);
  pm_host_write32(LIST_BUF2 + 0x108, 16);
  expect("sgl segment in last segment", io(sqe), 0x400d);

  /* An SGL longer than the transfer leaves the rest unused. */
  sqe_rw(sqe, 0x01, 1, 0, 2, DATA_BUF, 0);
  sqe[0] |= 1 << 14;
  sqe[8] = 2000;
  expect("sgl long", io(sqe), 0);
  sqe[9] = 0x40 << 24;
  sqe[8] = 1024;
  expect("sgl keyed", io(sqe), 0x4011);
  expect("sgl keyed block", pm_last_fail_block(), 0);
  sqe[9] = 0x01 << 24;
  expect("sgl subtype", io(sqe), 0x4011);
  pm_feature("sgl", 0);
}

/* A write whose SGL turns bad at block 2 puts blocks 0 and 1 on the media. A
 * read that loses its SGL leaves the described bytes undefined and touches no
 * other byte. */
static void sgl_desc(long long addr, long long data, int len, int type)
{
  host_write64(addr, data);
  pm_host_write32(addr + 8, len);
  pm_host_write32(addr + 12, type << 24);
}

static void test_sgl_faults(void)
{
  int sqe[16];
  int i;

  setup();
  pm_set_ns(1, 1000, 0, 0, 0, 0, 0, 1);
  pm_feature("sgl", 1);
  host_fill(DATA_BUF, 4096, 21);

  /* four 300-byte pieces, then a reserved type */
  for (i = 0; i < 4; i++)
    sgl_desc(LIST_BUF + 16 * i, DATA_BUF + 1 + 301 * i, 300, 0x00);
  sgl_desc(LIST_BUF + 64, DATA_BUF + 2000, 1000, 0x60);
  sqe_rw(sqe, 0x01, 1, 10, 4, LIST_BUF, 0);
  sqe[0] |= 1 << 14;
  sqe[8] = 80;
  sqe[9] = 0x30 << 24;
  expect("sgl reserved type", io(sqe), 0x4011);
  expect("sgl reserved type block", pm_last_fail_block(), 2);
  expect("sgl block 0 written", pm_media_written(1, 10), 1);
  expect("sgl block 1 written", pm_media_written(1, 11), 1);
  expect("sgl block 2 kept", pm_media_written(1, 12), 0);
  expect("sgl block 1 bytes", pm_media_read32(1, 11, 88), pm_host_read32(DATA_BUF + 1 + 301 * 2));

  /* the SGL ends 10 bytes short */
  sgl_desc(LIST_BUF + 64, DATA_BUF + 2000, 838, 0x00);
  expect("sgl too short", io(sqe), 0x400f);
  expect("sgl too short block", pm_last_fail_block(), 3);

  /* a segment descriptor that is not last */
  sgl_desc(LIST_BUF + 16, LIST_BUF2, 32, 0x20);
  expect("sgl segment not last", io(sqe), 0x400d);
  expect("sgl segment not last block", pm_last_fail_block(), 0);

  /* a segment length that is no multiple of 16 */
  sgl_desc(LIST_BUF + 16, DATA_BUF + 302, 300, 0x00);
  sgl_desc(LIST_BUF + 48, LIST_BUF2, 24, 0x30);
  sqe[8] = 64;
  sqe[9] = 0x20 << 24;
  expect("sgl segment length", io(sqe), 0x400d);
  expect("sgl segment length block", pm_last_fail_block(), 1);

  /* an error response on the second segment */
  sgl_desc(LIST_BUF + 48, LIST_BUF2, 32, 0x30);
  sgl_desc(LIST_BUF2, DATA_BUF + 1000, 900, 0x00);
  sgl_desc(LIST_BUF2 + 16, DATA_BUF + 3000, 400, 0x00);
  expect("sgl chain ok", io(sqe), 0);
  pm_host_err_window(LIST_BUF2 + 16, 4, 1);
  expect("sgl segment read error", io(sqe), 0x0004);
  expect("sgl segment read error block", pm_last_fail_block(), 3);

  /* the same on a read: described bytes undefined, the rest untouched */
  host_fill(READ_BUF, 4096, 5);
  host_fill(READ_BUF + 0x1000, 4096, 6);
  sgl_desc(LIST_BUF, READ_BUF + 1, 300, 0x00);
  sgl_desc(LIST_BUF + 16, READ_BUF + 400, 300, 0x00);
  sgl_desc(LIST_BUF + 32, 0, 300, 0x10);
  sgl_desc(LIST_BUF2, READ_BUF + 0x1000, 900, 0x00);
  sqe_rw(sqe, 0x02, 1, 10, 4, LIST_BUF, 0);
  sqe[0] |= 1 << 14;
  sqe[8] = 64;
  sqe[9] = 0x20 << 24;
  expect("sgl read error", io(sqe), 0x0004);
  expect("sgl read error block", pm_last_fail_block(), 3);
  expect("sgl read described", pm_host_dontcare(READ_BUF + 401), 1);
  expect("sgl read bucket kept", pm_host_dontcare(READ_BUF + 800), 0);
  expect("sgl read past piece", pm_host_dontcare(READ_BUF + 301), 0);
  expect("sgl read lost piece", pm_host_dontcare(READ_BUF + 0x1000 + 900), 0);
  pm_host_err_window(LIST_BUF2 + 16, 4, 0);
  pm_host_clear_dontcare();

  /* a read with buckets delivers the rest */
  expect("sgl read bucket", io(sqe), 0);
  expect("sgl read bucket data", pm_host_read32(READ_BUF + 400), pm_media_read32(1, 10, 300));
  expect("sgl read bucket skipped", pm_host_read8(READ_BUF + 800), (5 + 7 * 800 + 3) & 0xff);
  pm_feature("sgl", 0);
}

/* Separate metadata through MPTR, both PSDTs. */
static void test_sgl_meta(void)
{
  int sqe[16];

  setup();
  pm_set_ns(1, 1000, 0, 16, 0, 0, 0, 1);
  pm_feature("sgl", 1);
  host_fill(DATA_BUF, 4096, 33);
  host_fill(META_BUF, 256, 44);

  sqe_rw(sqe, 0x01, 1, 20, 3, DATA_BUF, 0);
  sqe[0] |= 1 << 14;
  sqe[8] = 1536;
  sqe[4] = (int)(META_BUF + 3);
  expect("sgl meta contiguous", io(sqe), 0);
  expect("sgl meta byte offset", pm_media_read32(1, 21, 512), pm_host_read32(META_BUF + 3 + 16));

  sgl_desc(LIST_BUF, META_BUF + 5, 48, 0x00);
  sqe[0] = (sqe[0] & ~(3 << 14)) | (2 << 14);
  sqe[4] = (int)LIST_BUF;
  expect("sgl meta descriptor", io(sqe), 0);
  expect("sgl meta descriptor data", pm_media_read32(1, 22, 512), pm_host_read32(META_BUF + 5 + 32));
  sgl_desc(LIST_BUF, META_BUF + 5, 47, 0x00);
  expect("sgl meta short", io(sqe), 0x4010);
  expect("sgl meta short block", pm_last_fail_block(), 0);
  sgl_desc(LIST_BUF, LIST_BUF2, 48, 0x30);
  expect("sgl meta segment", io(sqe), 0x4011);
  sgl_desc(LIST_BUF, META_BUF, 48, 0x10);
  expect("sgl meta bucket", io(sqe), 0x4011);
  sgl_desc(LIST_BUF, META_BUF + 5, 480, 0x00);
  expect("sgl meta long", io(sqe), 0);
  pm_feature("sgl", 0);
}

/* ABORT, EVENTS AND ERROR LOG */
static int cqe(int sqid, int cid, int status, int dw0, int *expect_dw0)
{
  int expect_status;

  if (!pm_err_cqe(sqid, cid, status, dw0, 1, &expect_status, expect_dw0))
    return -2;
  return expect_status;
}

static void abort_sqe(int *sqe, int cid, int sqid, int target_cid)
{
  sqe_clear(sqe, 0x08, cid);
  sqe[10] = sqid | (target_cid << 16);
}

static void test_abort(void)
{
  int sqe[16];
  int dw0;
  int i;

  setup();
  pm_err_journal(1);
  host_fill(READ_BUF, 512, 3);
  pm_media_write32(1, 7, 0, 0x11223344);
  sqe_rw(sqe, 0x02, 1, 7, 1, READ_BUF, 0);
  sqe[0] = (sqe[0] & 0xffff) | (0x20 << 16);
  expect("abort target read", io(sqe), 0);
  expect("abort target read data", pm_host_read32(READ_BUF), 0x11223344);

  abort_sqe(sqe, 0x30, 1, 0x20);
  expect("abort armed", submit(0, sqe, NULL), PM_NO_COMPLETION);
  expect("abort armed count", pm_err_aborts_armed(), 1);
  expect("abort target aborted", cqe(1, 0x20, PM_ABORT_REQUESTED, 0, &dw0), PM_ABORT_REQUESTED);
  expect("abort read rolled back", host_equal(READ_BUF, READ_BUF, 4) &&
         pm_host_read32(READ_BUF) != 0x11223344, 1);
  expect("abort must say aborted", cqe(0, 0x30, 0, 1, &dw0), 0);
  expect("abort must say aborted dw0", dw0, 0);
  expect("abort disarmed", pm_err_aborts_armed(), 0);

  /* Abort first, not aborted, then the target must complete normally */
  sqe_rw(sqe, 0x01, 1, 9, 1, DATA_BUF, 0);
  sqe[0] = (sqe[0] & 0xffff) | (0x21 << 16);
  expect("abort target write", io(sqe), 0);
  abort_sqe(sqe, 0x31, 1, 0x21);
  expect("abort armed again", submit(0, sqe, NULL), PM_NO_COMPLETION);
  expect("abort reports not aborted", cqe(0, 0x31, 0, 1, &dw0), 0);
  expect("abort reports not aborted dw0", dw0, 1);
  expect("target must complete", cqe(1, 0x21, PM_ABORT_REQUESTED, 0, &dw0), -2);

  /* unknown CID, SQID 0, missing SQ, limit */
  abort_sqe(sqe, 0x32, 0, 0x32);
  expect("abort sqid 0", submit(0, sqe, &dw0), 0);
  expect("abort sqid 0 dw0", dw0, 1);
  abort_sqe(sqe, 0x33, 5, 1);
  expect("abort missing sq", submit(0, sqe, &dw0), 0);
  expect("abort missing sq dw0", dw0, 1);
  for (i = 0; i < 4; i++) {
    abort_sqe(sqe, 0x40 + i, 1, 0x100 + i);
    expect("abort unknown armed", submit(0, sqe, NULL), PM_NO_COMPLETION);
  }
  abort_sqe(sqe, 0x45, 1, 0x103);
  expect("abort of an armed target", submit(0, sqe, &dw0), 0);
  expect("abort of an armed target dw0", dw0, 1);
  abort_sqe(sqe, 0x44, 1, 0x104);
  expect("abort limit", submit(0, sqe, &dw0), PM_ABORT_LIMIT);
  expect("abort limit dw0", dw0, 1);
  expect("abort unknown not aborted", cqe(0, 0x40, 0, 0, &dw0), 0);
  expect("abort unknown not aborted dw0", dw0, 1);

  /* a command submitted after its Abort may still be caught */
  sqe_rw(sqe, 0x01, 1, 11, 1, DATA_BUF, 0);
  sqe[0] = (sqe[0] & 0xffff) | (0x101 << 16);
  expect("late target", io(sqe), 0);
  expect("late target aborted", cqe(1, 0x101, PM_ABORT_REQUESTED, 0, &dw0), PM_ABORT_REQUESTED);
  expect("late target abort", cqe(0, 0x41, 0, 1, &dw0), 0);
  expect("late target abort dw0", dw0, 0);
  expect("late write rolled back", pm_media_written(1, 11), 0);

  pm_err_shutdown();
  expect("shutdown abort", cqe(0, 0x42, 0, 0, &dw0), 0);
  expect("shutdown abort dw0", dw0, 1);
  pm_err_journal(0);
}

static void test_events(void)
{
  int sqe[16];
  int dw0;
  int i;

  setup();
  for (i = 0; i < 4; i++) {
    sqe_clear(sqe, 0x0c, 0x50 + i);
    expect("aer waits", submit(0, sqe, NULL), PM_NO_COMPLETION);
  }
  sqe_clear(sqe, 0x0c, 0x54);
  expect("aer limit", submit(0, sqe, NULL), PM_AER_LIMIT);
  expect("aers waiting", pm_err_aers_waiting(), 4);

  pm_err_doorbell(5, 0, 0);
  pm_err_doorbell(6, 0, 0);
  pm_err_event(0x00020102);
  pm_err_unmask(0);
  pm_err_doorbell(1, 1, 1);
  pm_err_doorbell(7, 0, 0);
  expect("aer oldest", cqe(0, 0x50, 0, 0, &dw0), 0);
  expect("aer oldest dw0", dw0, PM_EVENT_DOORBELL_REGISTER);
  expect("aer other type", cqe(0, 0x51, 0, 0, &dw0), 0);
  expect("aer other type dw0", dw0, 0x00020102);
  expect("aer masked event after unmask", cqe(0, 0x52, 0, 0, &dw0), 0);
  expect("aer masked event after unmask dw0", dw0, PM_EVENT_DOORBELL_REGISTER);
  expect("event kept while masked", pm_err_events_pending(), 1);
  pm_err_unmask(0);
  expect("aer first kept event", cqe(0, 0x53, 0, 0, &dw0), 0);
  expect("aer first kept event dw0", dw0, PM_EVENT_DOORBELL_VALUE);

  pm_err_event(0x00ab0003);
  pm_err_event(0x00cd0001);
  expect("events of two types kept", pm_err_events_pending(), 2);
  sqe_clear(sqe, 0x0c, 0x55);
  expect("aer takes the lowest type", submit(0, sqe, &dw0), 0);
  expect("aer lowest type dw0", dw0, 0x00cd0001);
  expect("log of doorbells", pm_err_log_count(), 4);
}

static void test_error_log(void)
{
  int sqe[16];
  int entry[16];
  int dw0;

  setup();
  sqe_rw(sqe, 0x02, 1, 2000, 1, READ_BUF, 0);
  sqe[0] = (sqe[0] & 0xffff) | (0x60 << 16);
  expect("log lba range", io(sqe), 0x4080);
  expect("log lba range cqe", cqe(1, 0x60, 0x4080, 0, &dw0), -2);
  pm_err_doorbell(9, 1, 1);
  expect("log count", pm_err_log_count(), 2);

  memset(entry, 0, sizeof(entry));
  entry[0] = 2;
  entry[2] = (int)0xffffffffu;
  entry[3] = (int)0xffff0000u;
  entry[8] = 9 | (1 << 16);
  expect("log doorbell flags", pm_err_log_match(entry), -1);
  entry[8] = 9 | (3 << 16);
  expect("log doorbell entry", pm_err_log_match(entry), 1);
  expect("log doorbell entry once", pm_err_log_match(entry), -1);
  memset(entry, 0, sizeof(entry));
  entry[0] = 1;
  entry[2] = 1 | (0x60 << 16);
  entry[3] = (int)((0x4080u << 1) | 1 | 0xffff0000u);
  entry[4] = 2000;
  expect("log namespace of the command", pm_err_log_match(entry), -1);
  entry[6] = 1;
  entry[4] = 2001;
  expect("log lba is the slba", pm_err_log_match(entry), -1);
  entry[4] = 2000;
  expect("log location of slba", pm_err_log_match(entry), -1);
  entry[3] = (int)((0x4080u << 1) | 1 | 0x00280000u);
  expect("log command entry", pm_err_log_match(entry), 0);
}

/* 64-BIT GUARD */
static void set_pi64(unsigned char *pi, unsigned long long guard, unsigned apptag,
                     unsigned long long space)
{
  int i;

  for (i = 0; i < 8; i++)
    pi[i] = (unsigned char)(guard >> (56 - 8 * i));
  pi[8] = (unsigned char)(apptag >> 8);
  pi[9] = (unsigned char)apptag;
  for (i = 0; i < 6; i++)
    pi[10 + i] = (unsigned char)(space >> (40 - 8 * i));
}

static unsigned long long media_be(int nsid, long long lba, int offset, int len)
{
  unsigned long long value = 0;
  int i;

  for (i = 0; i < len; i++)
    value = value << 8 | media_byte(nsid, lba, offset + i);
  return value;
}

/* The tag field of the 64-bit guard format: CDW3[15:0] above CDW14. */
static void sqe_pi64(int *sqe, int pract, int prchk, int stc, unsigned long long field, int lbat,
                     int lbatm)
{
  sqe_pi(sqe, pract, prchk, (unsigned)field, lbat, lbatm);
  sqe[12] |= stc << 24;
  sqe[3] = (int)((field >> 32) & 0xffff);
}

static void pi_clear(int *sqe)
{
  sqe[3] = 0;
  sqe[12] &= 0xffff;
}

static void test_guard64_known(void)
{
  static unsigned char block[4096];
  int sqe[16];
  int i;

  setup();

  /* 4 KiB blocks with 16 bytes of metadata: insert, then check and strip. */
  pm_set_ns(1, 1000, 1, 16, 1, 1, 0, 1);
  pm_set_ns_pi(1, 2, 16, 0xffff);
  for (i = 0; i < 4096; i++)
    pm_host_write8(DATA_BUF + i, i & 0xff);
  sqe_rw(sqe, 0x01, 1, 100, 1, DATA_BUF, 0);
  sqe_pi64(sqe, 1, 7, 1, 0xabcd00000064ull, 0x1234, 0xffff);
  expect("g64 insert", io(sqe), 0);
  expect("g64 insert guard", (long long)media_be(1, 100, 4096, 8), (long long)0x3e729f5f6750449cull);
  expect("g64 insert apptag", (long long)media_be(1, 100, 4104, 2), 0x1234);
  expect("g64 insert space", (long long)media_be(1, 100, 4106, 6), 0xabcd00000064ll);

  sqe_rw(sqe, 0x02, 1, 100, 1, READ_BUF, 0);
  sqe_pi64(sqe, 1, 7, 1, 0xabcd00000064ull, 0x1234, 0xffff);
  expect("g64 strip", io(sqe), 0);
  expect("g64 strip data", host_equal(DATA_BUF, READ_BUF, 4096), 1);
  expect("g64 strip stops at data", pm_host_dontcare(READ_BUF + 4096) || pm_host_read32(READ_BUF + 4096), 0);

  /* Read with PRACT 0 passes the PI to the host. */
  sqe_rw(sqe, 0x02, 1, 100, 1, READ_BUF, READ_BUF + 0x1000);
  sqe_pi64(sqe, 0, 7, 1, 0xabcd00000064ull, 0x1234, 0xffff);
  expect("g64 pass", io(sqe), 0);
  expect("g64 pass guard high", pm_host_read32(READ_BUF + 4096), 0x5f9f723e);
  expect("g64 pass space low", pm_host_read32(READ_BUF + 4108), 0x64000000);

  /* Write Zeroes with the PI first: the guard of 4 KiB of zero bytes. */
  pm_set_ns(1, 1000, 1, 32, 1, 1, 1, 1);
  pm_set_ns_pi(1, 2, 0, 0);
  pm_media_write32(1, 200, 4120, -1);
  sqe_rw(sqe, 0x08, 1, 200, 2, 0, 0);
  sqe_pi64(sqe, 1, 0, 0, 0x123456789abcull, 0xbeef, 0);
  expect("g64 zeroes", io(sqe), 0);
  expect("g64 zeroes guard", (long long)media_be(1, 201, 4096, 8), (long long)0x6482d367eb22b64eull);
  expect("g64 zeroes apptag", (long long)media_be(1, 201, 4104, 2), 0xbeef);
  expect("g64 zeroes space", (long long)media_be(1, 201, 4106, 6), 0x123456789abdll);
  expect("g64 zeroes tail", pm_media_read32(1, 200, 4120), 0);

  /* Without PRACT the PI is zero as well. */
  sqe_rw(sqe, 0x08, 1, 200, 1, 0, 0);
  expect("g64 zeroes plain", io(sqe), 0);
  expect("g64 zeroes plain guard", (long long)media_be(1, 200, 4096, 8), 0);

  /* PI last in 32 bytes: the guard covers data and the first 16 metadata bytes. */
  pm_set_ns(1, 1000, 1, 32, 1, 1, 0, 1);
  pm_set_ns_pi(1, 2, 0, 0);
  sqe_rw(sqe, 0x08, 1, 300, 1, 0, 0);
  sqe_pi64(sqe, 1, 0, 0, 300, 0, 0);
  expect("g64 zeroes last", io(sqe), 0);
  memset(block, 0, sizeof(block));
  {
    long long crc = pm_crc64_start();

    for (i = 0; i < 4096 + 16; i++)
      crc = pm_crc64_byte(crc, 0);
    expect("g64 zeroes last guard", (long long)media_be(1, 300, 4112, 8), pm_crc64_final(crc));
  }
  expect("g64 zeroes last space", (long long)media_be(1, 300, 4122, 6), 300);
}

/* 4 KiB blocks with 16 bytes of metadata, built by hand on the host. Two of
 * them take three pages, so PRP2 points to a list of the next two. */
#define G64_BLOCK (4096 + 16)
#define G64_LIST (DATA_BUF + 0xf0000)

static void host_block64(long long addr, int seed, int apptag, unsigned long long space,
                         int bad_guard)
{
  static unsigned char block[G64_BLOCK];
  long long crc;
  int i;

  for (i = 0; i < 4096; i++)
    block[i] = (unsigned char)(seed + i * 5);
  crc = pm_crc64_start();
  for (i = 0; i < 4096; i++)
    crc = pm_crc64_byte(crc, block[i]);
  set_pi64(block + 4096, (unsigned long long)pm_crc64_final(crc) ^ (unsigned)bad_guard, apptag,
           space);
  host_write_bytes(addr, block, G64_BLOCK);
  host_write64(G64_LIST, DATA_BUF + 0x1000);
  host_write64(G64_LIST + 8, DATA_BUF + 0x2000);
}

static int write64(long long slba, int nblk, int prchk, int stc, unsigned long long field,
                   int lbat, int lbatm)
{
  int sqe[16];

  sqe_rw(sqe, 0x01, 1, slba, nblk, DATA_BUF, G64_LIST);
  sqe_pi64(sqe, 0, prchk, stc, field, lbat, lbatm);
  return io(sqe);
}

static void test_guard64_checks(void)
{
  int sqe[16];

  setup();

  /* Type 1, STS 16: storage tag 5A5Ah, reference tags 32 bits wide. */
  pm_set_ns(1, 1000, 1, 16, 1, 1, 0, 1);
  pm_set_ns_pi(1, 2, 16, 0x00ff);
  host_block64(DATA_BUF, 1, 0x0042, 0x5a5a00000010ull, 0);
  host_block64(DATA_BUF + G64_BLOCK, 2, 0x0042, 0x5a5a00000011ull, 0);
  expect("g64 check pass", write64(16, 2, 7, 1, 0x5a5a00000010ull, 0x42, 0xffff), 0);
  expect("g64 check written", pm_media_written(1, 17), 1);

  host_block64(DATA_BUF + G64_BLOCK, 2, 0x0042, 0x5a5a00000011ull, 1);
  expect("g64 reftag", write64(20, 2, 7, 1, 0x5a5a00000014ull, 0x42, 0xffff), 0x0284);
  expect("g64 reftag block", pm_last_fail_block(), 0);
  expect("g64 guard", write64(16, 2, 7, 1, 0x5a5a00000010ull, 0x42, 0xffff), 0x0282);
  expect("g64 guard block", pm_last_fail_block(), 1);
  expect("g64 guard unchecked", write64(16, 2, 3, 1, 0x5a5a00000010ull, 0x42, 0xffff), 0);

  host_block64(DATA_BUF + G64_BLOCK, 2, 0x0043, 0x5a5a00000011ull, 0);
  expect("g64 apptag", write64(16, 2, 7, 1, 0x5a5a00000010ull, 0x42, 0xffff), 0x0283);
  expect("g64 apptag masked", write64(16, 2, 7, 1, 0x5a5a00000010ull, 0x42, 0xfffe), 0);

  /* Application tag before reference tag before storage tag. */
  host_block64(DATA_BUF + G64_BLOCK, 2, 0x0043, 0x5b4a00000099ull, 0);
  expect("g64 apptag first", write64(16, 2, 7, 1, 0x5a5a00000010ull, 0x42, 0xffff), 0x0283);
  expect("g64 reftag first", write64(16, 2, 5, 1, 0x5a5a00000010ull, 0x42, 0xffff), 0x0284);
  host_block64(DATA_BUF + G64_BLOCK, 2, 0x0042, 0x5a4a00000011ull, 0);
  expect("g64 storage", write64(16, 2, 7, 1, 0x5a5a00000010ull, 0x42, 0xffff), 0x0288);
  expect("g64 storage block", pm_last_fail_block(), 1);
  expect("g64 storage media before", pm_media_written(1, 16), 1);
  expect("g64 storage without stc", write64(16, 2, 7, 0, 0x5a5a00000010ull, 0x42, 0xffff), 0);
  expect("g64 storage without prchk 1", write64(16, 2, 5, 1, 0x5a5a00000010ull, 0x42, 0xffff), 0);

  /* LBSTM 00FFh compares the low byte only. */
  host_block64(DATA_BUF + G64_BLOCK, 2, 0x0042, 0xa55a00000011ull, 0);
  expect("g64 storage masked", write64(16, 2, 7, 1, 0x5a5a00000010ull, 0x42, 0xffff), 0);
  host_block64(DATA_BUF + G64_BLOCK, 2, 0x0042, 0x5a5b00000011ull, 0);
  expect("g64 storage mask bit", write64(16, 2, 7, 1, 0x5a5a00000010ull, 0x42, 0xffff), 0x0288);
  pm_set_ns_pi(1, 2, 49, 0);
  pm_set_ns_pi(1, 1, 0, 0);
  expect("g64 bad format kept out", write64(16, 2, 7, 1, 0x5a5a00000010ull, 0x42, 0xffff), 0x0288);

  /* Type 1 initial tag: the low 32 bits against SLBA, the storage tag is free. */
  expect("g64 initial tag", write64(16, 2, 7, 1, 0x5a5a00000011ull, 0x42, 0xffff), 0x4181);
  expect("g64 initial tag unchecked", write64(16, 2, 6, 0, 0x5a5a00000011ull, 0x42, 0xffff), 0);

  /* Storage tag failures reach the error log with their LBA. */
  {
    int entry[16];
    int dw0;

    host_block64(DATA_BUF, 1, 0x0042, 0x5a5a00000030ull, 0);
    host_block64(DATA_BUF + G64_BLOCK, 2, 0x0042, 0x5a0000000031ull, 0);
    sqe_rw(sqe, 0x01, 1, 0x30, 2, DATA_BUF, G64_LIST);
    sqe[0] = (sqe[0] & 0xffff) | (0x61 << 16);
    sqe_pi64(sqe, 0, 7, 1, 0x5a5a00000030ull, 0x42, 0xffff);
    expect("g64 storage log", io(sqe), 0x0288);
    expect("g64 storage log cqe", cqe(1, 0x61, 0x0288, 0, &dw0), -2);
    memset(entry, 0, sizeof(entry));
    entry[0] = pm_err_log_count();
    entry[2] = 1 | (0x61 << 16);
    entry[3] = (int)((0x0288u << 1) | 1 | 0xffff0000u);
    entry[4] = 0x31;
    entry[6] = 1;
    expect("g64 storage log entry", pm_err_log_match(entry) >= 0, 1);
  }

  /* Check disable of types 1 and 2 by the application tag alone. */
  host_block64(DATA_BUF, 1, 0x0042, 0x5a5a00000010ull, 0);
  host_block64(DATA_BUF + G64_BLOCK, 2, 0xffff, 0x000000000000ull, 1);
  expect("g64 type 1 disable", write64(16, 2, 7, 1, 0x5a5a00000010ull, 0x42, 0xffff), 0);
  pm_set_ns(1, 1000, 1, 16, 1, 2, 0, 1);
  pm_set_ns_pi(1, 2, 16, 0x00ff);
  expect("g64 type 2 disable", write64(16, 2, 7, 1, 0x5a5a00000010ull, 0x42, 0xffff), 0);

  /* Type 3: the reference tag bits all ones as well, whatever the storage tag. */
  pm_set_ns(1, 1000, 1, 16, 1, 3, 0, 1);
  pm_set_ns_pi(1, 2, 16, 0x00ff);
  host_block64(DATA_BUF, 1, 0x0042, 0x5a5a00000010ull, 0);
  host_block64(DATA_BUF + G64_BLOCK, 2, 0xffff, 0x1234ffffffffull, 1);
  expect("g64 type 3 disable", write64(16, 2, 7, 1, 0x5a5a00000010ull, 0x42, 0xffff), 0);
  host_block64(DATA_BUF + G64_BLOCK, 2, 0xffff, 0x1234fffffffeull, 1);
  expect("g64 type 3 checked", write64(16, 2, 7, 1, 0x5a5a00000010ull, 0x42, 0xffff), 0x0282);
  host_block64(DATA_BUF + G64_BLOCK, 2, 0x0042, 0x5a5a00000010ull, 0);
  expect("g64 type 3 fixed reftag", write64(16, 2, 7, 1, 0x5a5a00000010ull, 0x42, 0xffff), 0);

  /* STS 48: no reference tag, the application tag alone disables. */
  pm_set_ns_pi(1, 2, 48, 0xffffffffffffll);
  host_block64(DATA_BUF + G64_BLOCK, 2, 0xffff, 0x000000000000ull, 1);
  expect("g64 sts 48 disable", write64(16, 2, 7, 1, 0x5a5a00000010ull, 0x42, 0xffff), 0);
  pm_set_ns(1, 1000, 1, 16, 1, 1, 0, 1);
  pm_set_ns_pi(1, 2, 48, 0xffffffffffffll);
  host_block64(DATA_BUF, 1, 0x0042, 0x5a5a00000010ull, 0);
  host_block64(DATA_BUF + G64_BLOCK, 2, 0x0042, 0x5a5a00000010ull, 0);
  expect("g64 sts 48 no reftag", write64(16, 2, 7, 1, 0x5a5a00000010ull, 0x42, 0xffff), 0);
  expect("g64 sts 48 no initial check", write64(16, 2, 7, 1, 0x5a5a00000099ull, 0x42, 0xffff),
         0x0288);
}

static void test_guard64_layouts(void)
{
  static unsigned char block[4128];
  int sqe[16];
  int i;

  setup();

  /* The reference tag wraps in its 32 bits and leaves the storage tag alone. */
  pm_set_ns(1, 1000, 1, 16, 1, 2, 0, 1);
  pm_set_ns_pi(1, 2, 16, 0xffff);
  host_fill(DATA_BUF, 8192, 3);
  sqe_rw(sqe, 0x01, 1, 40, 2, DATA_BUF, DATA_BUF + 0x1000);
  sqe_pi64(sqe, 1, 7, 1, 0x7777ffffffffull, 0, 0);
  expect("g64 wrap insert", io(sqe), 0);
  expect("g64 wrap block 0", (long long)media_be(1, 40, 4106, 6), 0x7777ffffffffll);
  expect("g64 wrap block 1", (long long)media_be(1, 41, 4106, 6), 0x777700000000ll);
  sqe_rw(sqe, 0x02, 1, 40, 2, READ_BUF, READ_BUF + 0x1000);
  sqe_pi64(sqe, 1, 7, 1, 0x7777ffffffffull, 0, 0);
  expect("g64 wrap strip", io(sqe), 0);
  sqe_pi64(sqe, 1, 7, 1, 0x7777fffffffeull, 0, 0);
  expect("g64 wrap reftag", io(sqe), 0x0284);

  /* STS 0: the wrap is at 2^48. */
  pm_set_ns_pi(1, 2, 0, 0);
  sqe_rw(sqe, 0x01, 1, 42, 2, DATA_BUF, DATA_BUF + 0x1000);
  sqe_pi64(sqe, 1, 0, 0, 0xffffffffffffull, 0, 0);
  expect("g64 wrap 48", io(sqe), 0);
  expect("g64 wrap 48 block 1", (long long)media_be(1, 43, 4106, 6), 0);

  /* 32 bytes of metadata with PRACT overwrite the last 16 and pass on read. */
  pm_set_ns(1, 1000, 1, 32, 1, 1, 0, 1);
  pm_set_ns_pi(1, 2, 0, 0);
  host_fill(DATA_BUF, 4128, 11);
  sqe_rw(sqe, 0x01, 1, 50, 1, DATA_BUF, DATA_BUF + 0x1000);
  sqe_pi64(sqe, 1, 0, 0, 50, 0x0a0b, 0);
  expect("g64 overwrite", io(sqe), 0);
  for (i = 0; i < 4112; i++)
    block[i] = (unsigned char)pm_host_read8(DATA_BUF + i);
  {
    long long crc = pm_crc64_start();

    for (i = 0; i < 4112; i++)
      crc = pm_crc64_byte(crc, block[i]);
    expect("g64 overwrite guard", (long long)media_be(1, 50, 4112, 8), pm_crc64_final(crc));
  }
  expect("g64 overwrite keeps metadata", pm_media_read32(1, 50, 4096),
         pm_host_read32(DATA_BUF + 4096));
  sqe_rw(sqe, 0x02, 1, 50, 1, READ_BUF, READ_BUF + 0x1000);
  sqe_pi64(sqe, 1, 7, 0, 50, 0x0a0b, 0xffff);
  expect("g64 overwrite read", io(sqe), 0);
  expect("g64 overwrite read passes pi", pm_host_read32(READ_BUF + 4124), 0x32000000);

  /* A 16-bit guard namespace with 16 bytes overwrites, and ignores CDW3 and STC. */
  pm_set_ns(1, 1000, 0, 16, 1, 1, 0, 1);
  pm_set_ns_pi(1, 0, 0, 0xffff);
  host_fill(DATA_BUF, 528, 13);
  sqe_rw(sqe, 0x01, 1, 60, 1, DATA_BUF, 0);
  sqe_pi64(sqe, 1, 7, 1, 0x99990000003cull, 0, 0);
  expect("g16 overwrite", io(sqe), 0);
  expect("g16 overwrite reftag", media_be32(1, 60, 524), 60);
  expect("g16 overwrite keeps metadata", pm_media_read32(1, 60, 516), pm_host_read32(DATA_BUF + 516));

  /* Separate metadata: insert and strip leave MPTR alone, PRACT 0 moves 16 bytes. */
  pm_set_ns(1, 1000, 1, 16, 0, 1, 1, 1);
  pm_set_ns_pi(1, 2, 8, 0xff);
  pm_host_write32(META_BUF, 0x5a5a5a5a);
  host_fill(DATA_BUF, 8192, 17);
  sqe_rw(sqe, 0x01, 1, 70, 2, DATA_BUF, DATA_BUF + 0x1000);
  sqe[4] = (int)META_BUF;
  sqe_pi64(sqe, 1, 0, 0, 0x210000000046ull, 0x77, 0);
  expect("g64 insert separate", io(sqe), 0);
  expect("g64 insert separate space", (long long)media_be(1, 71, 4106, 6), 0x210000000047ll);
  sqe_rw(sqe, 0x02, 1, 70, 2, READ_BUF, READ_BUF + 0x1000);
  sqe[4] = (int)META_BUF;
  sqe_pi64(sqe, 1, 7, 1, 0x210000000046ull, 0x77, 0xffff);
  expect("g64 strip separate", io(sqe), 0);
  expect("g64 mptr untouched", pm_host_read32(META_BUF), 0x5a5a5a5a);
  sqe_pi64(sqe, 0, 7, 1, 0x220000000046ull, 0x77, 0xffff);
  expect("g64 read separate storage", io(sqe), 0x0288);
  pi_clear(sqe);
  sqe_pi64(sqe, 0, 7, 1, 0x210000000046ull, 0x77, 0xffff);
  expect("g64 read separate", io(sqe), 0);
  expect("g64 mptr space", pm_host_read32(META_BUF + 16 + 12), 0x47000000);

  /* SGL data and metadata carry the same blocks. */
  sqe_rw(sqe, 0x02, 1, 70, 2, 0, 0);
  sqe[0] |= 1 << 14;
  sqe[4] = (int)(META_BUF + 0x100);
  sqe[6] = (int)READ_BUF;
  sqe[8] = 8192;
  sqe[9] = 0;
  sqe_pi64(sqe, 0, 7, 1, 0x210000000046ull, 0x77, 0xffff);
  expect("g64 sgl read", io(sqe), 0);
  expect("g64 sgl meta", pm_host_read32(META_BUF + 0x100 + 28), 0x47000000);

  /* A bad second block leaves exactly the first on the media. */
  pm_set_ns(1, 1000, 1, 16, 1, 1, 0, 1);
  pm_set_ns_pi(1, 2, 0, 0);
  host_block64(DATA_BUF, 1, 0, 0x80, 0);
  host_block64(DATA_BUF + G64_BLOCK, 2, 0, 0x82, 0);
  expect("g64 write stops", write64(0x80, 2, 7, 0, 0x80, 0, 0), 0x0284);
  expect("g64 write stops first", pm_media_written(1, 0x80), 1);
  expect("g64 write stops second", pm_media_written(1, 0x81), 0);
}

/* DATASET MANAGEMENT */
static void dsm_range(long long list, int index, long long slba, unsigned blocks)
{
  pm_host_write32(list + 16 * index, 0x5a000000 | index);
  pm_host_write32(list + 16 * index + 4, (int)blocks);
  host_write64(list + 16 * index + 8, slba);
}

static void sqe_dsm(int *sqe, int cid, int nsid, int ranges, int ad, long long prp1,
                    long long prp2)
{
  sqe_clear(sqe, 0x09, cid);
  sqe[1] = nsid;
  sqe[6] = (int)prp1;
  sqe[7] = (int)(prp1 >> 32);
  sqe[8] = (int)prp2;
  sqe[9] = (int)(prp2 >> 32);
  sqe[10] = ranges - 1;
  sqe[11] = (ad ? 4 : 0) | 3;
}

static void media_blocks(int nsid, long long slba, int count, int bytes)
{
  int i;
  int offset;

  for (i = 0; i < count; i++)
    for (offset = 0; offset < bytes; offset += 4)
      pm_media_write32(nsid, slba + i, offset, (int)(0x3c000000u | (unsigned)(slba + i) << 12 |
                                                     (unsigned)offset));
}

static int written_count(int nsid, long long slba, int count)
{
  int written = 0;
  int i;

  for (i = 0; i < count; i++)
    written += pm_media_written(nsid, slba + i);
  return written;
}

static int log_has(int sqid, int cid, int status, int location, int nsid, long long lba)
{
  int entry[16];

  memset(entry, 0, sizeof(entry));
  entry[0] = pm_err_log_count();
  entry[2] = sqid | (cid << 16);
  entry[3] = (int)(((unsigned)status << 1) | 1 | ((unsigned)location << 16));
  entry[4] = (int)lba;
  entry[5] = (int)(lba >> 32);
  entry[6] = nsid;
  return pm_err_log_match(entry) >= 0;
}

static void test_dsm(void)
{
  unsigned char list[4096];
  int sqe[16];
  int dw0;
  int i;

  setup();
  pm_set_ns(2, 100, 0, 0, 0, 0, 0, 0);
  media_blocks(1, 0, 8, 512);
  media_blocks(1, 995, 5, 512);

  /* Decode checks in the order of Read and Write, whatever AD says */
  dsm_range(RANGE_BUF, 0, 0, 1);
  sqe_dsm(sqe, 1, 0, 1, 1, RANGE_BUF, 0);
  sqe[0] |= 1 << 8;
  expect("dsm fuse before nsid", io(sqe), 0x4002);
  sqe[0] &= ~(3 << 8);
  expect("dsm nsid 0", io(sqe), 0x400b);
  sqe[1] = 2;
  expect("dsm nsid inactive", io(sqe), 0x400b);
  sqe[1] = 1;
  sqe[0] |= 3 << 14;
  sqe[6] = (int)RANGE_BUF + 2;
  expect("dsm psdt before prp1", io(sqe), 0x4002);
  sqe[0] &= ~(3 << 14);
  expect("dsm prp1 offset", io(sqe), 0x4013);
  sqe[11] = 0;
  expect("dsm prp1 offset ad clear", io(sqe), 0x4013);
  sqe[6] = (int)RANGE_BUF;
  sqe[0] |= 1 << 14;
  pm_feature("sgl", 0);
  expect("dsm sgl off", io(sqe), 0x4002);
  pm_feature("sgl", 1);

  /* AD clear: the list is neither read nor checked */
  dsm_range(RANGE_BUF, 0, 2, 3);
  dsm_range(RANGE_BUF, 1, 999, 5);
  sqe_dsm(sqe, 1, 1, 2, 0, RANGE_BUF, 0);
  pm_host_err_window(RANGE_BUF, 16, 1);
  expect("dsm ad clear", io(sqe), 0);
  expect("dsm ad clear alt", pm_alt_status(), PM_NO_ALT);
  expect("dsm ad clear keeps media", written_count(1, 2, 3), 3);
  pm_host_err_window(RANGE_BUF, 16, 0);

  /* One range one block past NSZE, or wrapping in 64 bits, fails the list */
  dsm_range(RANGE_BUF, 0, 2, 3);
  dsm_range(RANGE_BUF, 1, 995, 5);
  dsm_range(RANGE_BUF, 2, 5000, 0);
  dsm_range(RANGE_BUF, 3, -1LL, 0);
  dsm_range(RANGE_BUF, 4, 996, 5);
  sqe_dsm(sqe, 1, 1, 5, 1, RANGE_BUF, 0);
  expect("dsm one past nsze", io(sqe), 0x4080);
  expect("dsm failure keeps media", written_count(1, 0, 8) + written_count(1, 995, 5), 13);
  dsm_range(RANGE_BUF, 4, -1LL, 1);
  expect("dsm carry at 2^64", io(sqe), 0x4080);
  dsm_range(RANGE_BUF, 4, (long long)0xfffffffffffffff0ull, 0x20);
  expect("dsm carry", io(sqe), 0x4080);
  dsm_range(RANGE_BUF, 4, 1000, 1);
  expect("dsm slba at nsze", io(sqe), 0x4080);

  /* Every range passes: one ends exactly at NSZE, two of length 0 lie past it */
  dsm_range(RANGE_BUF, 4, 999, 1);
  expect("dsm ranges pass", io(sqe), 0);
  expect("dsm deallocated", written_count(1, 2, 3) + written_count(1, 995, 5), 0);
  expect("dsm kept before", written_count(1, 0, 2), 2);
  expect("dsm kept after", written_count(1, 5, 3), 3);
  expect("dsm reads zero", pm_media_read32(1, 3, 100), 0);
  sqe_rw(sqe, 0x02, 1, 2, 2, READ_BUF, 0);
  host_fill(READ_BUF, 1024, 7);
  expect("dsm read deallocated", io(sqe), 0);
  expect("dsm read zeros", pm_host_read32(READ_BUF + 0) | pm_host_read32(READ_BUF + 1020), 0);
  pm_media_write32(1, 3, 8, 0x11111111);
  expect("dsm rewrite starts from zeros", pm_media_read32(1, 3, 4), 0);
  expect("dsm rewrite written", pm_media_written(1, 3), 1);

  /* 256 ranges from an offset in the first page into PRP2 */
  media_blocks(1, 10, 256, 512);
  for (i = 0; i < 256; i++) {
    int b;

    for (b = 0; b < 16; b++)
      list[16 * i + b] = 0;
    list[16 * i + 4] = (unsigned char)(i % 2);
    list[16 * i + 8] = (unsigned char)(10 + i);
    list[16 * i + 9] = (unsigned char)((10 + i) >> 8);
  }
  for (i = 0; i < 4096; i++)
    pm_host_write8(i < 48 ? RANGE_BUF + 0x1000 - 48 + i : RANGE_BUF + 0x3000 + i - 48, list[i]);
  sqe_dsm(sqe, 1, 1, 256, 1, RANGE_BUF + 0x1000 - 48, RANGE_BUF + 0x3000);
  pm_host_err_window(RANGE_BUF + 0x3000 + 2000, 4, 1);
  expect("dsm list error", io(sqe), 0x0004);
  expect("dsm list error keeps media", written_count(1, 10, 256), 256);
  pm_host_err_window(RANGE_BUF + 0x3000 + 2000, 4, 0);
  expect("dsm 256 ranges", io(sqe), 0);
  expect("dsm odd ranges", written_count(1, 10, 256), 128);
  expect("dsm length 0 keeps", pm_media_written(1, 10), 1);
  expect("dsm length 1", pm_media_written(1, 265), 0);

  /* SGL: a data block, a short list, a keyed block, and a bit bucket, which
     a range list refuses as a Write does */
  media_blocks(1, 20, 4, 512);
  dsm_range(RANGE_BUF + 0x2003, 0, 20, 2);
  dsm_range(RANGE_BUF + 0x2003, 1, 5000, 9);
  sqe_dsm(sqe, 1, 1, 2, 1, RANGE_BUF + 0x2003, 0);
  sqe[0] |= 1 << 14;
  sqe[8] = 16;
  expect("dsm sgl short", io(sqe), 0x400f);
  sqe[9] = 0x40 << 24;
  expect("dsm sgl keyed", io(sqe), 0x4011);
  sgl_desc(LIST_BUF, RANGE_BUF + 0x2003, 16, 0x00);
  sgl_desc(LIST_BUF + 16, 0, 16, 0x10);
  sqe[6] = (int)LIST_BUF;
  sqe[7] = 0;
  sqe[8] = 32;
  sqe[9] = 0x30 << 24;
  expect("dsm sgl bucket", io(sqe), 0x4011);
  expect("dsm sgl bucket keeps", written_count(1, 20, 4), 4);
  sgl_desc(LIST_BUF + 16, RANGE_BUF + 0x2013, 16, 0x00);
  expect("dsm sgl two pieces", io(sqe), 0x4080);

  /* A window in the beat below an unaligned PRP1 may be read */
  media_blocks(1, 30, 2, 512);
  dsm_range(RANGE_BUF + 0x104, 0, 30, 2);
  sqe_dsm(sqe, 1, 1, 1, 1, RANGE_BUF + 0x104, 0);
  pm_host_err_window(RANGE_BUF + 0x100, 4, 1);
  expect("dsm beat head", io(sqe), 0);
  expect("dsm beat head alt", pm_alt_status(), 0x0004);
  expect("dsm beat head media", pm_media_dontcare(1, 31, 0), 1);
  pm_host_err_window(RANGE_BUF + 0x100, 4, 0);
  pm_media_clear_dontcare();

  /* Error log: the NSID as written, LBA 0, and the locations of decode */
  dsm_range(RANGE_BUF, 0, 990, 20);
  sqe_dsm(sqe, 0x70, 1, 1, 1, RANGE_BUF, 0);
  expect("dsm log range", io(sqe), 0x4080);
  expect("dsm log range cqe", cqe(1, 0x70, 0x4080, 0, &dw0), -2);
  expect("dsm log range entry", log_has(1, 0x70, 0x4080, 0xffff, 1, 0), 1);
  sqe_dsm(sqe, 0x71, 7, 1, 0, RANGE_BUF, 0);
  expect("dsm log nsid", io(sqe), 0x400b);
  expect("dsm log nsid cqe", cqe(1, 0x71, 0x400b, 0, &dw0), -2);
  expect("dsm log nsid entry", log_has(1, 0x71, 0x400b, 0x0004, 7, 0), 1);
  sqe_dsm(sqe, 0x72, 1, 1, 1, RANGE_BUF + 1, 0);
  expect("dsm log prp1", io(sqe), 0x4013);
  expect("dsm log prp1 cqe", cqe(1, 0x72, 0x4013, 0, &dw0), -2);
  expect("dsm log prp1 entry", log_has(1, 0x72, 0x4013, 0x0018, 1, 0), 1);

  /* An aborted Deallocate deallocates nothing */
  pm_err_journal(1);
  media_blocks(1, 40, 1, 512);
  dsm_range(RANGE_BUF, 0, 40, 1);
  sqe_dsm(sqe, 0x73, 1, 1, 1, RANGE_BUF, 0);
  expect("dsm abort target", io(sqe), 0);
  expect("dsm abort target deallocates", pm_media_written(1, 40), 0);
  abort_sqe(sqe, 0x74, 1, 0x73);
  expect("dsm abort armed", submit(0, sqe, NULL), PM_NO_COMPLETION);
  expect("dsm aborted", cqe(1, 0x73, PM_ABORT_REQUESTED, 0, &dw0), PM_ABORT_REQUESTED);
  expect("dsm aborted keeps media", pm_media_written(1, 40), 1);
  expect("dsm aborted media data", pm_media_read32(1, 40, 0), 0x3c028000);
  expect("dsm abort entry", log_has(1, 0x73, PM_ABORT_REQUESTED, 0xffff, 1, 0), 1);
  expect("dsm abort cqe", cqe(0, 0x74, 0, 0, &dw0), 0);
  pm_err_journal(0);
}

/* NEVER-WRITTEN AND DEALLOCATED BLOCKS */
static int host_pattern_errors(long long addr, int len, int pi_offset, int pi_size)
{
  int errors = 0;
  int i;

  for (i = 0; i < len; i++) {
    int want = i >= pi_offset && i < pi_offset + pi_size ? 0xff : 0;

    errors += pm_host_read8(addr + i) != want;
  }
  return errors;
}

static void test_read_pattern(void)
{
  int sqe[16];

  setup();

  /* 16-bit guard, PI last and first in 16 bytes of metadata */
  pm_set_ns(1, 1000, 0, 16, 1, 1, 0, 1);
  host_fill(READ_BUF, 1056, 1);
  sqe_rw(sqe, 0x02, 1, 300, 2, READ_BUF, 0);
  sqe_pi(sqe, 0, 7, 300, 0x1234, 0xffff);
  expect("g16 last never written", io(sqe), 0);
  expect("g16 last pattern", host_pattern_errors(READ_BUF, 528, 520, 8) +
         host_pattern_errors(READ_BUF + 528, 528, 520, 8), 0);
  expect("g16 last media read", pm_media_read32(1, 301, 520), -1);
  expect("g16 last media data", pm_media_read32(1, 301, 512), 0);
  pm_set_ns(1, 1000, 0, 16, 1, 1, 1, 1);
  expect("g16 first never written", io(sqe), 0);
  expect("g16 first pattern", host_pattern_errors(READ_BUF, 528, 512, 8), 0);

  /* Type 3 needs the reference tag all ones too, which the pattern has */
  pm_set_ns(1, 1000, 0, 8, 1, 3, 0, 1);
  sqe_rw(sqe, 0x02, 1, 300, 1, READ_BUF, 0);
  sqe_pi(sqe, 0, 7, 5, 0x1234, 0xffff);
  expect("g16 type 3 never written", io(sqe), 0);
  expect("g16 type 3 pattern", host_pattern_errors(READ_BUF, 520, 512, 8), 0);

  /* PRACT 1 strips the PI and hands zeros to the host */
  pm_set_ns(1, 1000, 0, 8, 0, 2, 0, 1);
  host_fill(READ_BUF, 512, 2);
  sqe_rw(sqe, 0x02, 1, 310, 1, READ_BUF, 0);
  sqe_pi(sqe, 1, 7, 310, 0x1234, 0xffff);
  expect("g16 strip never written", io(sqe), 0);
  expect("g16 strip zeros", host_pattern_errors(READ_BUF, 512, 0, 0), 0);

  /* 64-bit guard, PI last and first in 32 bytes, STC and every PRCHK bit */
  pm_set_ns(1, 1000, 1, 32, 1, 1, 0, 1);
  pm_set_ns_pi(1, 2, 16, 0xffff);
  host_fill(READ_BUF, 4128, 3);
  sqe_rw(sqe, 0x02, 1, 320, 1, READ_BUF, READ_BUF + 0x1000);
  sqe_pi64(sqe, 0, 7, 1, 0x5a5a00000140ull, 0x1234, 0xffff);
  expect("g64 last never written", io(sqe), 0);
  expect("g64 last pattern", host_pattern_errors(READ_BUF, 4128, 4112, 16), 0);
  pm_set_ns(1, 1000, 1, 32, 1, 3, 1, 1);
  pm_set_ns_pi(1, 2, 16, 0xffff);
  expect("g64 first type 3", io(sqe), 0);
  expect("g64 first pattern", host_pattern_errors(READ_BUF, 4128, 4096, 16), 0);
  expect("g64 first media read", pm_media_read32(1, 320, 4108), -1);
  expect("g64 first media tail", pm_media_read32(1, 320, 4112), 0);
  pm_set_ns_pi(1, 2, 48, 0xffffffffffffll);
  expect("g64 sts 48 never written", io(sqe), 0);

  /* A block written with PI and then deallocated reads the same way */
  pm_set_ns(1, 1000, 1, 16, 1, 1, 0, 1);
  pm_set_ns_pi(1, 2, 0, 0);
  host_fill(DATA_BUF, 4096, 4);
  sqe_rw(sqe, 0x01, 1, 330, 1, DATA_BUF, 0);
  sqe_pi64(sqe, 1, 0, 0, 330, 0x77, 0);
  expect("g64 written", io(sqe), 0);
  dsm_range(RANGE_BUF, 0, 330, 1);
  sqe_dsm(sqe, 1, 1, 1, 1, RANGE_BUF, 0);
  expect("g64 deallocate", io(sqe), 0);
  expect("g64 deallocated", pm_media_written(1, 330), 0);
  sqe_rw(sqe, 0x02, 1, 330, 1, READ_BUF, READ_BUF + 0x1000);
  sqe_pi64(sqe, 0, 7, 0, 330, 0x77, 0xffff);
  expect("g64 read deallocated", io(sqe), 0);
  expect("g64 deallocated pattern", host_pattern_errors(READ_BUF, 4112, 4096, 16), 0);

  /* Compare takes the same pattern */
  sqe_rw(sqe, 0x05, 1, 330, 1, READ_BUF, READ_BUF + 0x1000);
  sqe_pi64(sqe, 0, 7, 0, 330, 0x77, 0xffff);
  expect("g64 compare pattern", io(sqe), 0);
  pm_host_write8(READ_BUF + 4100, 0);
  sqe_pi64(sqe, 0, 0, 0, 330, 0x77, 0xffff);
  expect("g64 compare zero pi", io(sqe), 0x0285);
  sqe_rw(sqe, 0x05, 1, 330, 1, DATA_BUF, 0);
  host_fill(DATA_BUF, 4096, 0);
  memset(sqe + 14, 0, 2 * sizeof(int));
  {
    int i;

    for (i = 0; i < 4096; i++)
      pm_host_write8(DATA_BUF + i, 0);
  }
  sqe_pi64(sqe, 1, 0, 0, 330, 0x77, 0);
  expect("g64 compare generated pi", io(sqe), 0x0285);

  /* Write Zeroes writes the block, so it is not deallocated */
  sqe_rw(sqe, 0x08, 1, 340, 1, 0, 0);
  expect("zeroes", io(sqe), 0);
  expect("zeroes written", pm_media_written(1, 340), 1);
  expect("zeroes pi", pm_media_read32(1, 340, 4096), 0);
}

/* WRITE FAULT AT A FLAGGED BLOCK */
static void host_block16(long long addr, int seed, unsigned reftag, int bad_guard)
{
  unsigned char block[520];
  int i;

  for (i = 0; i < 512; i++)
    block[i] = (unsigned char)(seed + i * 3);
  set_pi(block + 512, (unsigned)pm_crc16(block, 512) ^ (unsigned)bad_guard, 0x0001, reftag);
  host_write_bytes(addr, block, 520);
}

static void test_write_fault_rule(void)
{
  int sqe[16];

  setup();
  pm_set_ns(1, 1000, 0, 8, 1, 1, 0, 1);
  host_block16(DATA_BUF, 1, 600, 0);
  host_block16(DATA_BUF + 520, 2, 601, 1);
  host_block16(DATA_BUF + 1040, 3, 602, 0);
  sqe_rw(sqe, 0x01, 1, 600, 3, DATA_BUF, 0);
  sqe_pi(sqe, 0, 7, 600, 0x0001, 0xffff);

  /* A fault at the flagged block is never reported */
  pm_media_error(1, 601, PM_MEDIA_WRITE_FAULT);
  expect("fault at flagged block", io(sqe), 0x0282);
  expect("fault at flagged block index", pm_last_fail_block(), 1);
  expect("fault at flagged block alt", pm_alt_status(), PM_NO_ALT);
  expect("fault at flagged block media", written_count(1, 600, 3), 1);
  expect("fault at flagged block kept", pm_media_dontcare(1, 601, 0), 0);
  pm_media_error(1, 601, PM_MEDIA_OK);

  /* nor one after it */
  pm_media_error(1, 602, PM_MEDIA_WRITE_FAULT);
  expect("fault after flagged block", io(sqe), 0x0282);
  pm_media_error(1, 602, PM_MEDIA_OK);

  /* A fault before it is */
  pm_media_error(1, 600, PM_MEDIA_WRITE_FAULT);
  expect("fault before flagged block", io(sqe), 0x0280);
  expect("fault before flagged block index", pm_last_fail_block(), 0);
  expect("fault before flagged block media", pm_media_dontcare(1, 600, 0), 1);
  pm_media_error(1, 600, PM_MEDIA_OK);
  pm_media_clear_dontcare();

  /* Compare: an unrecovered block that fails its check is not compared */
  pm_media_error(1, 601, PM_MEDIA_UNRECOVERED);
  sqe[0] = (sqe[0] & ~0xff) | 0x05;
  expect("unrecovered at flagged block", io(sqe), 0x0282);
  pm_media_error(1, 601, PM_MEDIA_OK);
}

/* INITIAL REFERENCE TAG LOCATION */
static void test_tag_location(void)
{
  int sqe[16];
  int dw0;

  setup();
  pm_set_ns(1, 1000, 1, 16, 1, 1, 0, 1);
  pm_set_ns_pi(1, 2, 0, 0);

  /* STS 0: a 48-bit reference tag, bits 47:32 from CDW3 */
  sqe_rw(sqe, 0x01, 1, 0x30, 1, DATA_BUF, 0);
  sqe[0] = (sqe[0] & 0xffff) | (0x80 << 16);
  sqe_pi64(sqe, 0, 1, 0, 0x000100000030ull, 0, 0);
  expect("tag high only", io(sqe), 0x4181);
  expect("tag high only cqe", cqe(1, 0x80, 0x4181, 0, &dw0), -2);
  expect("tag high only entry", log_has(1, 0x80, 0x4181, 0x000c, 1, 0x30), 1);

  sqe[0] = (sqe[0] & 0xffff) | (0x81 << 16);
  pi_clear(sqe);
  sqe_pi64(sqe, 0, 1, 0, 0x000000000031ull, 0, 0);
  expect("tag low", io(sqe), 0x4181);
  expect("tag low cqe", cqe(1, 0x81, 0x4181, 0, &dw0), -2);
  expect("tag low entry", log_has(1, 0x81, 0x4181, 0x0038, 1, 0x30), 1);

  sqe[0] = (sqe[0] & 0xffff) | (0x82 << 16);
  pi_clear(sqe);
  sqe_pi64(sqe, 0, 1, 0, 0x000100000031ull, 0, 0);
  expect("tag both", io(sqe), 0x4181);
  expect("tag both cqe", cqe(1, 0x82, 0x4181, 0, &dw0), -2);
  expect("tag both entry", log_has(1, 0x82, 0x4181, 0x0038, 1, 0x30), 1);

  /* STS 16: the reference tag is CDW14 alone */
  pm_set_ns_pi(1, 2, 16, 0xffff);
  sqe[0] = (sqe[0] & 0xffff) | (0x83 << 16);
  pi_clear(sqe);
  sqe_pi64(sqe, 0, 1, 0, 0x5a5a00000031ull, 0, 0);
  expect("tag sts 16", io(sqe), 0x4181);
  expect("tag sts 16 cqe", cqe(1, 0x83, 0x4181, 0, &dw0), -2);
  expect("tag sts 16 entry", log_has(1, 0x83, 0x4181, 0x0038, 1, 0x30), 1);

  /* 16-bit guard: CDW14 */
  pm_set_ns(1, 1000, 0, 8, 1, 1, 0, 1);
  sqe[0] = (sqe[0] & 0xffff) | (0x84 << 16);
  pi_clear(sqe);
  sqe_pi64(sqe, 0, 1, 0, 0x000100000031ull, 0, 0);
  expect("tag g16", io(sqe), 0x4181);
  expect("tag g16 cqe", cqe(1, 0x84, 0x4181, 0, &dw0), -2);
  expect("tag g16 entry", log_has(1, 0x84, 0x4181, 0x0038, 1, 0x30), 1);
}

/* FIRMWARE COMMANDS WITH HOST DATA */
static unsigned host_sum(long long addr, int bytes)
{
  unsigned sum = 0;
  int i;

  for (i = 0; i < bytes; i += 4)
    sum += (unsigned)pm_host_read32(addr + i);
  return sum;
}

static void sqe_fw(int *sqe, int opcode, int cid, unsigned numd, unsigned cdw11, long long prp1,
                   long long prp2)
{
  sqe_clear(sqe, opcode, cid);
  sqe[1] = 1;
  sqe[6] = (int)prp1;
  sqe[7] = (int)(prp1 >> 32);
  sqe[8] = (int)prp2;
  sqe[9] = (int)(prp2 >> 32);
  sqe[10] = (int)numd;
  sqe[11] = (int)cdw11;
}

static void test_fw_commands(void)
{
  int sqe[16];
  int dw0;

  setup();
  pm_fw_config(4096, 0);
  host_fill(DATA_BUF, 0x3000, 91);

  /* Firmware Image Download in two pieces, the second across a page */
  sqe_fw(sqe, 0x11, 0x90, 1023, 0, DATA_BUF, 0);
  expect("image first piece", submit(0, sqe, &dw0), 0);
  expect("image first piece dw0", dw0, 0);
  expect("image byte 0", pm_fw_image_read32(0), pm_host_read32(DATA_BUF));
  expect("image byte 4092", pm_fw_image_read32(4092), pm_host_read32(DATA_BUF + 4092));
  sqe_fw(sqe, 0x11, 0x91, 511, 1024, DATA_BUF + 0x1c00, DATA_BUF + 0x2000);
  expect("image second piece", submit(0, sqe, NULL), 0);
  expect("image offset", pm_fw_image_read32(4096), pm_host_read32(DATA_BUF + 0x1c00));
  expect("image second page", pm_fw_image_read32(4096 + 1024), pm_host_read32(DATA_BUF + 0x2000));
  expect("image end", pm_fw_image_read32(4096 + 2048), 0);
  sqe_fw(sqe, 0x11, 0x92, 0, (1 << 18) - 1, DATA_BUF + 8, 0);
  expect("image last dword", submit(0, sqe, NULL), 0);
  expect("image last dword data", pm_fw_image_read32((1 << 20) - 4), pm_host_read32(DATA_BUF + 8));

  /* Limits and data pointers */
  sqe_fw(sqe, 0x11, 0x93, 1, (1 << 18) - 1, DATA_BUF, 0);
  expect("image past end", submit(0, sqe, NULL), 0x4002);
  sqe_fw(sqe, 0x11, 0x93, 32768, 0, DATA_BUF, 0);
  expect("image over mdts", submit(0, sqe, NULL), 0x4002);
  sqe_fw(sqe, 0x11, 0x93, 3, 0, DATA_BUF, 0);
  sqe[0] |= 1 << 14;
  expect("image sgl without sgls", submit(0, sqe, NULL), 0x4002);
  sqe[0] |= 3 << 14;
  expect("image psdt 11b", submit(0, sqe, NULL), 0x4002);

  /* An error line in the third request of 1,000 bytes leaves the image */
  pm_fw_config(1000, 0);
  host_fill(DATA_BUF, 4096, 92);
  pm_host_err_window(DATA_BUF + 2400, 16, 1);
  sqe_fw(sqe, 0x11, 0x94, 1023, 0, DATA_BUF, 0);
  expect("image error", submit(0, sqe, NULL), 0x0004);
  expect("image error keeps image", pm_fw_image_read32(0) != pm_host_read32(DATA_BUF), 1);
  pm_host_err_window(DATA_BUF + 2400, 16, 0);
  expect("image in requests of 1,000", submit(0, sqe, NULL), 0);
  expect("image in requests data", pm_fw_image_read32(3000), pm_host_read32(DATA_BUF + 3000));

  /* SGL once SGLS allows it, and no bit bucket from the host */
  pm_fw_config(4096, 0x000f0001);
  sqe_fw(sqe, 0x11, 0x95, 255, 0, DATA_BUF + 0x2001, 0);
  sqe[0] |= 1 << 14;
  sqe[8] = 1024;
  expect("image sgl", submit(0, sqe, NULL), 0);
  expect("image sgl byte offset", pm_fw_image_read32(0), pm_host_read32(DATA_BUF + 0x2001));
  sgl_desc(LIST_BUF, DATA_BUF, 512, 0x00);
  sgl_desc(LIST_BUF + 16, 0, 512, 0x10);
  sqe_fw(sqe, 0x11, 0x96, 255, 0, LIST_BUF, 0);
  sqe[0] |= 1 << 14;
  sqe[8] = 32;
  sqe[9] = 0x30 << 24;
  expect("image sgl bucket", submit(0, sqe, NULL), 0x0004);

  /* Vendor specific 81h returns the sum of its dwords */
  pm_fw_config(4096, 0);
  sqe_fw(sqe, 0x81, 0xa0, 3, 0, DATA_BUF + 0x100, 0);
  expect("sum of 16 bytes", submit(1, sqe, &dw0), 0);
  expect("sum of 16 bytes dw0", dw0, (int)host_sum(DATA_BUF + 0x100, 16));
  sqe_fw(sqe, 0x81, 0xa1, 1023, 0, DATA_BUF + 0x1004, DATA_BUF + 0x2000);
  expect("sum of 4 KiB", submit(1, sqe, &dw0), 0);
  expect("sum of 4 KiB dw0", dw0, (int)(host_sum(DATA_BUF + 0x1004, 4092) +
                                        (unsigned)pm_host_read32(DATA_BUF + 0x2000)));
  sqe_fw(sqe, 0x81, 0xa2, 1024, 0, DATA_BUF, DATA_BUF + 0x1000);
  expect("sum over 4 KiB", submit(1, sqe, NULL), 0x4002);
  sqe_fw(sqe, 0x81, 0xa3, 63, 0, DATA_BUF, 0);
  pm_host_err_window(DATA_BUF + 64, 1, 1);
  expect("sum error", submit(1, sqe, &dw0), 0x0004);
  expect("sum error dw0", dw0, 0);
  pm_host_err_window(DATA_BUF + 64, 1, 0);

  /* Dataset Management stays in hardware whatever the firmware switches say */
  dsm_range(RANGE_BUF, 0, 0, 1);
  sqe_dsm(sqe, 0xa4, 1, 1, 0, RANGE_BUF, 0);
  pm_feature("fw_reject", 1);
  expect("dsm with firmware rejecting", io(sqe), 0);
  sqe_fw(sqe, 0x81, 0xa5, 3, 0, DATA_BUF, 0);
  expect("sum with firmware rejecting", submit(1, sqe, NULL), 0x4001);
  pm_feature("fw_reject", 0);
  pm_feature("mbox", 1);
  expect("sum with the mailbox switch", submit(1, sqe, NULL), PM_NO_COMPLETION);
  sqe_dsm(sqe, 0xa6, 1, 1, 0, RANGE_BUF, 0);
  expect("dsm with the mailbox switch", io(sqe), 0);
  pm_feature("mbox", 0);
}

static void test_fmt_readback(void)
{
  int old = 0x00061003;

  expect("fmt 16-bit guard", pm_ns_fmt_readback(old, 0x00060803), 0x00060803);
  expect("fmt 64-bit guard", pm_ns_fmt_readback(old, 0x10261003), 0x10261003);
  expect("fmt sts 48", pm_ns_fmt_readback(old, 0x30261003), 0x30261003);
  expect("fmt sts 49", pm_ns_fmt_readback(old, 0x31261003), old);
  expect("fmt pif 01b", pm_ns_fmt_readback(old, 0x00161003), old);
  expect("fmt pif 11b", pm_ns_fmt_readback(old, 0x00361003), old);
  expect("fmt pif 00b with sts", pm_ns_fmt_readback(old, 0x01061003), old);
  expect("fmt 64-bit guard ms 8", pm_ns_fmt_readback(old, 0x00260803), old);
  expect("fmt 64-bit guard ms 12", pm_ns_fmt_readback(old, 0x00260c03), old);
  expect("fmt 64-bit guard without pi", pm_ns_fmt_readback(old, 0x05200803), 0x05200803);
  expect("fmt ms 10", pm_ns_fmt_readback(old, 0x00000a03), old);
  expect("fmt ms 68", pm_ns_fmt_readback(old, 0x00004403), old);
  expect("fmt 16-bit pi ms 4", pm_ns_fmt_readback(old, 0x00020403), old);
  expect("fmt unlisted bits", pm_ns_fmt_readback(old, (int)0x80c08003u | 0x00060803), 0x00060803);
  expect("fmt 64-bit guard 512", pm_ns_fmt_readback(old, 0x00261001), old);
  expect("fmt 64-bit guard 512 without pi", pm_ns_fmt_readback(old, 0x00201001), old);
  expect("fmt 64-bit guard 4096", pm_ns_fmt_readback(old, 0x00261003), 0x00261003);
  expect("fmt 16-bit guard 512", pm_ns_fmt_readback(old, 0x00061001), 0x00061001);
}

/* A refused PI format leaves the namespace as it was, here 4 KiB blocks
 * without metadata, so 33 blocks still break MDTS. */
static void test_fmt_kept(void)
{
  int sqe[16];

  setup();
  pm_set_ns(1, 1000, 1, 0, 0, 0, 0, 1);
  pm_set_ns_pi(1, 0, 0, 0);
  pm_set_ns(1, 1000, 0, 16, 1, 1, 0, 1);
  pm_set_ns_pi(1, 2, 0, 0);
  sqe_rw(sqe, 0x02, 1, 0, 33, READ_BUF, LIST_BUF);
  expect("fmt 512 refused", io(sqe), 0x4002);
  pm_set_ns(1, 1000, 0, 16, 1, 1, 0, 1);
  pm_set_ns_pi(1, 0, 0, 0);
  expect("fmt 512 16-bit guard", io(sqe), 0);
}

/* ZONE APPEND */
static void sqe_append(int *sqe, int cid, int nsid, long long zslba, int nblk, long long prp1,
                       long long prp2)
{
  sqe_rw(sqe, 0x7d, nsid, zslba, nblk, prp1, prp2);
  sqe[0] = (sqe[0] & 0xffff) | (cid << 16);
}

/* The CQE as the testbench hands it over: the zone part first, then the
 * error unit. */
static int append_cqe(int cid, int status, long long alba, int *dw0, int *dw1)
{
  int expect;
  int err_status;
  int err_dw0;

  if (!pm_zone_cqe(1, cid, status, (int)alba, (int)(alba >> 32), &expect, dw0, dw1))
    return -2;
  pm_err_cqe(1, cid, status, (int)alba, 1, &err_status, &err_dw0);
  return expect;
}

/* Extended blocks of 512 data bytes and an 8-byte PI with reference tags
 * reftag + i. */
static void host_pi_blocks(long long addr, int blocks, unsigned reftag, unsigned apptag,
                           unsigned seed)
{
  unsigned char block[520];
  int b;
  int i;

  for (b = 0; b < blocks; b++) {
    for (i = 0; i < 512; i++)
      block[i] = (unsigned char)(seed + (unsigned)(b * 131 + i * 7));
    set_pi(block + 512, pm_crc16(block, 512), apptag, reftag + (unsigned)b);
    host_write_bytes(addr + b * 520, block, 520);
  }
}

static void test_zone_decode(void)
{
  int sqe[16];
  int dw0;

  setup();
  pm_set_ns(1, 0x10000, 0, 8, 1, 1, 0, 1);
  pm_set_ns(2, 0x10000, 0, 0, 0, 0, 0, 1);
  pm_set_ns_zone(1, 1, 8);

  /* ZONE and ZASL register rules */
  pm_set_ns_zone(2, 1, 3);
  expect("zone zse too small ignored", pm_ns_zone_readback(2), 0);
  pm_set_ns_zone(2, 1, 49);
  expect("zone zse too large ignored", pm_ns_zone_readback(2), 0);
  pm_set_ns_zone(2, 0, 12);
  expect("zone off keeps zse", pm_ns_zone_readback(2), 0x0c00);
  sqe_append(sqe, 0x10, 2, 0, 1, DATA_BUF, 0);
  expect("append to a namespace that is not zoned", io(sqe), 0x4001);
  sqe_append(sqe, 0x11, 5, 0, 1, DATA_BUF, 0);
  expect("append to an inactive namespace", io(sqe), 0x4001);
  pm_zone_zasl(1);
  pm_zone_zasl(6);
  expect("zasl above 5 ignored", pm_zone_zasl_readback(), 1);

  /* each check with every later one failing too */
  sqe_append(sqe, 0x20, 1, 0x1001, 300, 0x1002, 0);
  sqe[0] |= (1 << 8) | (3 << 14);
  sqe_pi(sqe, 0, 7, 0x55, 0, 0);
  expect("append fuse", io(sqe), 0x4002);
  expect("append fuse cqe", cqe(1, 0x20, 0x4002, 0, &dw0), -2);
  expect("append fuse entry", log_has(1, 0x20, 0x4002, 0x0001, 1, 0x1001), 1);
  sqe[0] &= ~(3 << 8);
  expect("append psdt", io(sqe), 0x4002);
  expect("append psdt cqe", cqe(1, 0x20, 0x4002, 0, &dw0), -2);
  expect("append psdt entry", log_has(1, 0x20, 0x4002, 0x0601, 1, 0x1001), 1);
  sqe[0] &= ~(3 << 14);
  expect("append prp1", io(sqe), 0x4013);
  sqe[6] = DATA_BUF;
  sqe[10] = 0xff80;
  expect("append range", io(sqe), 0x4080);
  sqe[10] = 0x1001;
  expect("append mdts", io(sqe), 0x4002);
  expect("append mdts cqe", cqe(1, 0x20, 0x4002, 0, &dw0), -2);
  expect("append mdts entry", log_has(1, 0x20, 0x4002, 0x0030, 1, 0x1001), 1);
  sqe[12] = (sqe[12] & ~0xffff) | 31;
  expect("append type 1 tag", io(sqe), 0x4181);
  expect("append type 1 tag cqe", cqe(1, 0x20, 0x4181, 0, &dw0), -2);
  expect("append type 1 tag entry", log_has(1, 0x20, 0x4181, 0x0038, 1, 0x1001), 1);
  sqe[14] = 0x1001;
  expect("append zone start", io(sqe), 0x4002);
  expect("append zone start cqe", cqe(1, 0x20, 0x4002, 0, &dw0), -2);
  expect("append zone start entry", log_has(1, 0x20, 0x4002, 0x0028, 1, 0x1001), 1);
  sqe[10] = 0x1000;
  sqe[14] = 0x1000;
  expect("append zasl", io(sqe), 0x4002);
  expect("append zasl cqe", cqe(1, 0x20, 0x4002, 0, &dw0), -2);
  expect("append zasl entry", log_has(1, 0x20, 0x4002, 0x0030, 1, 0x1000), 1);
  sqe[12] = (sqe[12] & ~0xffff) | 15;
  expect("append type 1 without piremap", io(sqe), 0x4181);
  expect("append piremap cqe", cqe(1, 0x20, 0x4181, 0, &dw0), -2);
  expect("append piremap entry", log_has(1, 0x20, 0x4181, 0x0133, 1, 0x1000), 1);

  /* Type 3 refuses PIREMAP, Type 2 takes either, no PI ignores it */
  pm_set_ns(1, 0x10000, 0, 8, 1, 3, 0, 1);
  sqe[12] |= 1 << 25;
  expect("append type 3 with piremap", io(sqe), 0x4181);
  pm_set_ns(1, 0x10000, 0, 0, 0, 0, 0, 1);
  sqe_append(sqe, 0x21, 1, 0x1000, 16, DATA_BUF, 0);
  sqe[12] |= (1 << 25) | (7 << 26);
  expect("append without pi ignores piremap", io(sqe), 0);
  expect("append pending", pm_zone_pending(), 1);
  expect("append no answer yet", append_cqe(0x21, 0, 0x1000, &dw0, &dw0), 0);
  expect("append with no allocation is reported", pm_zone_text()[0] != 0, 1);
  expect("append pending after cqe", pm_zone_pending(), 0);
  pm_zone_zasl(0);
  sqe[12] = (sqe[12] & ~0xffff) | 255;
  expect("append zasl 0 is mdts", io(sqe), 0);
}

static void test_zone_remap(void)
{
  unsigned char block[520];
  int sqe[16];
  int dw0;
  int dw1;
  int i;

  setup();

  /* The Type 2 example: ZSLBA 1000h, ILBRT 1000h, ALBA 1040h */
  pm_set_ns(1, 0x10000, 0, 8, 1, 2, 0, 1);
  pm_set_ns_zone(1, 1, 8);
  pm_zone_set(1, 0x1000, 0x2, 0x1040);
  host_pi_blocks(DATA_BUF, 8, 0x1000, 0x77, 5);
  sqe_append(sqe, 0x30, 1, 0x1000, 8, DATA_BUF, DATA_BUF + 4096);
  sqe_pi(sqe, 0, 7, 0x1000, 0x77, 0xffff);
  sqe[12] |= 1 << 25;
  expect("remap submit", io(sqe), 0);
  expect("remap allocation", pm_zone_alloc(1, 0x1000, 8, 0, 0x1040, 0), 0);
  expect("remap dont care before the completion", pm_media_dontcare(1, 0x1043, 0), 1);
  expect("remap cqe", append_cqe(0x30, 0, 0x1040, &dw0, &dw1), 0);
  expect("remap dw0", dw0, 0x1040);
  expect("remap dw1", dw1, 0);
  for (i = 0; i < 8; i++)
    expect("remap tag", media_be32(1, 0x1040 + i, 516), 0x1040 + i);
  for (i = 0; i < 512; i++)
    block[i] = (unsigned char)(5 + (unsigned)(3 * 131 + i * 7));
  expect("remap keeps guard", media_be32(1, 0x1043, 512) >> 16, pm_crc16(block, 512));
  expect("remap keeps apptag", media_be32(1, 0x1043, 512) & 0xffff, 0x77);
  expect("remap data", pm_media_read32(1, 0x1043, 0), pm_host_read32(DATA_BUF + 3 * 520));
  expect("remap write pointer", pm_zone_wp(1, 0x1000), 0x1048);
  expect("remap claimed", pm_zone_unclaimed(1), 0);

  /* Type 2 without PIREMAP writes ILBRT + i */
  host_pi_blocks(DATA_BUF, 2, 0x9000, 0x77, 6);
  sqe_append(sqe, 0x31, 1, 0x1000, 2, DATA_BUF, 0);
  sqe_pi(sqe, 0, 7, 0x9000, 0x77, 0xffff);
  expect("no remap submit", io(sqe), 0);
  expect("no remap allocation", pm_zone_alloc(1, 0x1000, 2, 0, 0x1048, 0), 0);
  expect("no remap cqe", append_cqe(0x31, 0, 0x1048, &dw0, &dw1), 0);
  expect("no remap tag", media_be32(1, 0x1049, 516), 0x9001);

  /* PRACT 1 generates the remapped tag: ILBRT 5, ALBA - ZSLBA 10h */
  pm_set_ns(1, 0x10000, 0, 8, 0, 2, 0, 1);
  host_fill(DATA_BUF, 4 * 512, 9);
  pm_zone_set(1, 0x2000, 0x2, 0x2010);
  sqe_append(sqe, 0x32, 1, 0x2000, 4, DATA_BUF, 0);
  sqe_pi(sqe, 1, 0, 5, 0x1234, 0);
  sqe[12] |= 1 << 25;
  expect("insert remap submit", io(sqe), 0);
  expect("insert remap allocation", pm_zone_alloc(1, 0x2000, 4, 0, 0x2010, 0), 0);
  expect("insert remap cqe", append_cqe(0x32, 0, 0x2010, &dw0, &dw1), 0);
  expect("insert remap tag", media_be32(1, 0x2012, 516), 0x17);
  expect("insert remap apptag", media_be32(1, 0x2012, 512) & 0xffff, 0x1234);

  /* Type 1: the remapped tag is the low bits of ALBA + i */
  pm_set_ns(1, 0x10000, 0, 8, 1, 1, 0, 1);
  pm_zone_set(1, 0x3000, 0x2, 0x3020);
  host_pi_blocks(DATA_BUF, 2, 0x3000, 0, 7);
  sqe_append(sqe, 0x33, 1, 0x3000, 2, DATA_BUF, 0);
  sqe_pi(sqe, 0, 7, 0x3000, 0, 0xffff);
  sqe[12] |= 1 << 25;
  expect("type 1 remap submit", io(sqe), 0);
  expect("type 1 remap allocation", pm_zone_alloc(1, 0x3000, 2, 0, 0x3020, 0), 0);
  expect("type 1 remap cqe", append_cqe(0x33, 0, 0x3020, &dw0, &dw1), 0);
  expect("type 1 remap tag", media_be32(1, 0x3021, 516), 0x3021);

  /* Application tag FFFFh skips the checks, and the tag is still remapped */
  set_pi(block + 512, 0xdead, 0xffff, 0x11111111);
  host_write_bytes(DATA_BUF + 512, block + 512, 8);
  sqe_append(sqe, 0x34, 1, 0x3000, 1, DATA_BUF, 0);
  sqe_pi(sqe, 0, 7, 0x3000, 0, 0xffff);
  sqe[12] |= 1 << 25;
  expect("escaped block submit", io(sqe), 0);
  expect("escaped block allocation", pm_zone_alloc(1, 0x3000, 1, 0, 0x3022, 0), 0);
  expect("escaped block cqe", append_cqe(0x34, 0, 0x3022, &dw0, &dw1), 0);
  expect("escaped block tag", media_be32(1, 0x3022, 516), 0x3022);
  expect("escaped block guard kept", media_be32(1, 0x3022, 512), 0xdeadffff);
}

static void test_zone_guard64(void)
{
  unsigned char block[4096 + 16];
  int sqe[16];
  int dw0;
  int dw1;
  int i;

  /* STS 16: R = 32, the storage tag ABCDh stays */
  setup();
  pm_set_ns(1, 0x10000, 1, 16, 1, 2, 0, 1);
  pm_set_ns_pi(1, 2, 16, 0xffff);
  pm_set_ns_zone(1, 1, 8);
  pm_zone_set(1, 0x100, 0x2, 0x110);
  for (i = 0; i < 4096; i++)
    block[i] = (unsigned char)(i * 13 + 1);
  set_pi64(block + 4096, 0, 0x4242, 0xabcd00000100ull);
  host_write_bytes(DATA_BUF, block, 4096 + 16);
  sqe_append(sqe, 0x40, 1, 0x100, 1, DATA_BUF, DATA_BUF + 4096);
  sqe_pi64(sqe, 0, 0, 0, 0xabcd00000100ull, 0x4242, 0xffff);
  sqe[12] |= 1 << 25;
  expect("g64 remap submit", io(sqe), 0);
  expect("g64 remap allocation", pm_zone_alloc(1, 0x100, 1, 0, 0x110, 0), 0);
  expect("g64 remap cqe", append_cqe(0x40, 0, 0x110, &dw0, &dw1), 0);
  expect("g64 remap space", (long long)media_be(1, 0x110, 4096 + 10, 6), 0xabcd00000110ll);
  expect("g64 remap guard kept", (long long)media_be(1, 0x110, 4096, 8), 0);

  /* STS 48: R = 0 and nothing changes */
  pm_set_ns_pi(1, 2, 48, 0);
  sqe_append(sqe, 0x41, 1, 0x100, 1, DATA_BUF, DATA_BUF + 4096);
  sqe_pi64(sqe, 0, 0, 0, 0xabcd00000100ull, 0x4242, 0xffff);
  sqe[12] |= 1 << 25;
  expect("g64 r0 submit", io(sqe), 0);
  expect("g64 r0 allocation", pm_zone_alloc(1, 0x100, 1, 0, 0x111, 0), 0);
  expect("g64 r0 cqe", append_cqe(0x41, 0, 0x111, &dw0, &dw1), 0);
  expect("g64 r0 space", (long long)media_be(1, 0x111, 4096 + 10, 6), 0xabcd00000100ll);

  /* ALBA above 4 GiB blocks in DW1 */
  pm_set_ns(1, 0x200000000ll, 1, 16, 1, 2, 0, 1);
  pm_set_ns_pi(1, 2, 0, 0);
  pm_set_ns_zone(1, 1, 16);
  pm_zone_set(1, 0x100000000ll, 0x2, 0x100000005ll);
  sqe_append(sqe, 0x42, 1, 0x100000000ll, 1, DATA_BUF, DATA_BUF + 4096);
  expect("dw1 submit", io(sqe), 0);
  expect("dw1 allocation", pm_zone_alloc(1, 0x100000000ll, 1, 0, 0x100000005ll, 0), 0);
  expect("dw1 cqe", append_cqe(0x42, 0, 0x100000005ll, &dw0, &dw1), 0);
  expect("dw1 low", dw0, 5);
  expect("dw1 high", dw1, 1);
}

static void test_zone_alloc(void)
{
  int sqe[16];
  int dw0;
  int dw1;
  int unclaimed;

  setup();
  pm_set_ns(1, 0x10000, 0, 8, 1, 2, 0, 1);
  pm_set_ns_zone(1, 1, 6);

  /* answered in the reverse order: the later command gets the lower ALBA */
  host_pi_blocks(DATA_BUF, 4, 0, 0, 11);
  host_pi_blocks(LIST_BUF, 2, 0, 0, 12);
  sqe_append(sqe, 0x50, 1, 0x40, 4, DATA_BUF, 0);
  expect("first submit", io(sqe), 0);
  sqe_append(sqe, 0x51, 1, 0x40, 2, LIST_BUF, 0);
  expect("second submit", io(sqe), 0);
  expect("second answered first", pm_zone_alloc(1, 0x40, 2, 0, 0x40, 0), 0);
  expect("overlapping answer refused", pm_zone_alloc(1, 0x40, 4, 0, 0x41, 0), 1);
  pm_zone_set(1, 0x40, 0x2, 0x42);
  expect("first answered second", pm_zone_alloc(1, 0x40, 4, 0, 0x42, 0), 0);
  expect("first cqe", append_cqe(0x50, 0, 0x42, &dw0, &dw1), 0);
  expect("first alba", dw0, 0x42);
  expect("first data", pm_media_read32(1, 0x45, 0), pm_host_read32(DATA_BUF + 3 * 520));
  expect("second cqe", append_cqe(0x51, 0, 0x40, &dw0, &dw1), 0);
  expect("second data", pm_media_read32(1, 0x41, 4), pm_host_read32(LIST_BUF + 520 + 4));

  /* a failed allocation decides, over a bad guard too, and writes nothing */
  pm_zone_set(1, 0x80, 0xe, -1);
  host_pi_blocks(DATA_BUF, 2, 0, 0, 13);
  pm_host_write8(DATA_BUF + 512, 0);
  pm_host_write8(DATA_BUF + 513, 0);
  sqe_append(sqe, 0x52, 1, 0x80, 2, DATA_BUF, 0);
  sqe_pi(sqe, 0, 4, 0, 0, 0);
  expect("full zone submit sees the guard", io(sqe), 0x0282);
  expect("full zone answer", pm_zone_alloc(1, 0x80, 2, 6, 0, 0), 0);
  expect("full zone wrong answer", pm_zone_alloc(1, 0x80, 2, 5, 0, 0), 1);
  expect("full zone cqe", append_cqe(0x52, 0x41b9, 0, &dw0, &dw1), 0x41b9);
  expect("full zone dw0", dw0, 0);
  expect("full zone entry", log_has(1, 0x52, 0x41b9, 0xffff, 1, 0x80), 1);

  /* a flagged block: the blocks before it are written, the write pointer
     stays past the whole append */
  sqe_append(sqe, 0x53, 1, 0xc0, 2, DATA_BUF + 520, 0);
  host_pi_blocks(DATA_BUF + 520, 1, 0, 0, 14);
  host_pi_blocks(DATA_BUF + 1040, 1, 0, 0, 15);
  pm_host_write8(DATA_BUF + 1040 + 512, 0x5a);
  sqe_pi(sqe, 0, 4, 0, 0, 0);
  expect("flagged submit", io(sqe), 0x0282);
  expect("flagged answer", pm_zone_alloc(1, 0xc0, 2, 0, 0xc0, 0), 0);
  expect("flagged cqe", append_cqe(0x53, 0x0282, 0, &dw0, &dw1), 0x0282);
  expect("flagged block 0 written", pm_media_written(1, 0xc0), 1);
  expect("flagged block 1 never written", pm_media_written(1, 0xc1), 0);
  expect("flagged block 1 checked", pm_media_dontcare(1, 0xc1, 0), 0);
  expect("flagged write pointer", pm_zone_wp(1, 0xc0), 0xc2);
  expect("flagged entry in its zone", log_has(1, 0x53, 0x0282, 0xffff, 1, 0xc1), 1);

  /* a write fault at ALBA + 1 */
  pm_media_error(1, 0xc3, PM_MEDIA_WRITE_FAULT);
  host_pi_blocks(DATA_BUF, 2, 0, 0, 16);
  sqe_append(sqe, 0x54, 1, 0xc0, 2, DATA_BUF, 0);
  expect("fault submit", io(sqe), 0);
  expect("fault answer", pm_zone_alloc(1, 0xc0, 2, 0, 0xc2, 0), 0);
  expect("fault cqe", append_cqe(0x54, 0x0280, 0, &dw0, &dw1), 0x0280);
  expect("fault block 0", pm_media_written(1, 0xc2), 1);
  expect("fault block 1 dont care", pm_media_dontcare(1, 0xc3, 0), 1);

  /* an aborted append leaves its allocation unclaimed and don't care */
  unclaimed = pm_zone_unclaimed(1);
  sqe_append(sqe, 0x55, 1, 0xc0, 1, DATA_BUF, 0);
  expect("aborted submit", io(sqe), 0);
  expect("aborted answer", pm_zone_alloc(1, 0xc0, 1, 0, 0xc4, 0), 0);
  expect("aborted cqe", append_cqe(0x55, 0x0007, 0, &dw0, &dw1), -2);
  expect("aborted unclaimed", pm_zone_unclaimed(1), unclaimed + 1);
  expect("aborted dont care", pm_media_dontcare(1, 0xc4, 0), 1);

  /* forced codes leave the zone alone */
  expect("forced answer", pm_zone_alloc(1, 0xc0, 1, 8, 0, 1), 0);
  expect("forced keeps the write pointer", pm_zone_wp(1, 0xc0), 0xc5);
}

static void test_zone_writes(void)
{
  int sqe[16];
  int dw0;

  setup();
  pm_set_ns(1, 0x1000, 0, 0, 0, 0, 0, 1);
  pm_set_ns_zone(1, 1, 4);
  host_fill(DATA_BUF, 8192, 17);

  sqe_rw(sqe, 0x01, 1, 0x11, 1, DATA_BUF, 0);
  expect("write off the pointer", io(sqe), 0x41bc);
  expect("write off the pointer writes nothing", pm_media_written(1, 0x11), 0);
  sqe_rw(sqe, 0x01, 1, 0x10, 4, DATA_BUF, 0);
  expect("write at the pointer", io(sqe), 0);
  expect("write moves the pointer", pm_zone_wp(1, 0x10), 0x14);
  expect("write opens", pm_zone_state(1, 0x10), 0x2);
  sqe_rw(sqe, 0x08, 1, 0x14, 13, 0, 0);
  expect("write zeroes across the end", io(sqe), 0x41b8);
  sqe_rw(sqe, 0x08, 1, 0x14, 12, 0, 0);
  expect("write zeroes to the end", io(sqe), 0);
  expect("full after the end", pm_zone_state(1, 0x10), 0xe);
  sqe_rw(sqe, 0x01, 1, 0x20, 1, DATA_BUF, 0);
  pm_zone_set(1, 0x20, 0xd, -1);
  expect("write read only", io(sqe), 0x41ba);
  pm_zone_set(1, 0x20, 0xf, -1);
  expect("write offline", io(sqe), 0x41bb);
  sqe_rw(sqe, 0x02, 1, 0x10, 20, READ_BUF, 0);
  expect("read anywhere", io(sqe), 0);
  expect("read above the pointer", pm_host_read32(READ_BUF + 16 * 512 + 4), 0);

  /* one active zone: a second zone cannot open */
  pm_zone_limits(1, 1, 0);
  pm_zone_set(1, 0x20, 0x1, -1);
  sqe_rw(sqe, 0x01, 1, 0x30, 1, DATA_BUF, 0);
  expect("first active", io(sqe), 0);
  sqe_append(sqe, 0x60, 1, 0x40, 1, DATA_BUF, 0);
  expect("second active submit", io(sqe), 0);
  expect("too many active", pm_zone_alloc(1, 0x40, 1, 10, 0, 0), 0);
  expect("too many active cqe", append_cqe(0x60, 0x01bd, 0, &dw0, &dw0), 0x01bd);

  /* one open zone: opening another closes the implicitly opened one */
  pm_zone_limits(1, 0, 1);
  sqe_rw(sqe, 0x01, 1, 0x40, 1, DATA_BUF, 0);
  expect("implicit close", io(sqe), 0);
  expect("closed", pm_zone_state(1, 0x30), 0x4);
  expect("opened", pm_zone_state(1, 0x40), 0x2);
  pm_zone_set(1, 0x40, 0x3, -1);
  sqe_rw(sqe, 0x01, 1, 0x50, 1, DATA_BUF, 0);
  expect("too many open", io(sqe), 0x01be);
  pm_zone_limits(1, 0, 0);
}

static void sqe_zone_send(int *sqe, int cid, long long zslba, int action, int all)
{
  sqe_clear(sqe, 0x79, cid);
  sqe[1] = 1;
  sqe[10] = (int)zslba;
  sqe[11] = (int)(zslba >> 32);
  sqe[13] = action | (all << 8);
}

static void test_zone_management(void)
{
  int sqe[16];

  setup();
  pm_set_ns(1, 0x1000, 0, 0, 0, 0, 0, 1);
  pm_set_ns_zone(1, 1, 8);
  host_fill(DATA_BUF, 4096, 19);

  sqe_rw(sqe, 0x01, 1, 0x100, 4, DATA_BUF, 0);
  expect("fill", io(sqe), 0);
  sqe_zone_send(sqe, 1, 0x100, 1, 0);
  expect("close", io(sqe), 0);
  expect("closed", pm_zone_state(1, 0x100), 0x4);
  sqe_zone_send(sqe, 1, 0x100, 3, 0);
  expect("open", io(sqe), 0);
  expect("explicitly open", pm_zone_state(1, 0x100), 0x3);
  sqe_zone_send(sqe, 1, 0x100, 2, 0);
  expect("finish", io(sqe), 0);
  expect("finished", pm_zone_state(1, 0x100), 0xe);
  expect("finish pointer", pm_zone_wp(1, 0x100), 0x200);
  sqe_zone_send(sqe, 1, 0x100, 3, 0);
  expect("open full", io(sqe), 0x41bf);
  sqe_zone_send(sqe, 1, 0x100, 4, 0);
  expect("reset", io(sqe), 0);
  expect("reset pointer", pm_zone_wp(1, 0x100), 0x100);
  expect("reset deallocates", pm_media_written(1, 0x101), 0);
  sqe_zone_send(sqe, 1, 0x101, 4, 0);
  expect("not a zone start", io(sqe), 0x4002);
  sqe_zone_send(sqe, 1, 0x1000, 4, 0);
  expect("past nsze", io(sqe), 0x4080);
  sqe_zone_send(sqe, 1, 0x100, 5, 0);
  expect("offline action refused", io(sqe), 0x4002);
  sqe_zone_send(sqe, 1, 0, 1, 0);
  expect("close empty", io(sqe), 0x41bf);
  pm_zone_set(1, 0x200, 0xd, -1);
  sqe_zone_send(sqe, 1, 0x200, 4, 0);
  expect("reset read only", io(sqe), 0x41ba);

  sqe_rw(sqe, 0x01, 1, 0x300, 2, DATA_BUF, 0);
  expect("fill again", io(sqe), 0);
  pm_zone_set(1, 0x400, 0xe, -1);
  sqe_zone_send(sqe, 1, 0x700, 4, 1);
  expect("reset all", io(sqe), 0);
  expect("reset all open", pm_zone_state(1, 0x300), 0x1);
  expect("reset all full", pm_zone_state(1, 0x400), 0x1);
  expect("reset all keeps read only", pm_zone_state(1, 0x200), 0xd);

  sqe[1] = 2;
  pm_set_ns(2, 0x1000, 0, 0, 0, 0, 0, 1);
  expect("send on a namespace that is not zoned", io(sqe), 0x4001);
  sqe[1] = 9;
  expect("send on an inactive namespace", io(sqe), 0x400b);
}

static void test_zone_report(void)
{
  int sqe[16];

  setup();
  pm_set_ns(1, 0x1000, 0, 0, 0, 0, 0, 1);
  pm_set_ns_zone(1, 1, 8);
  pm_zone_set(1, 0x200, 0x4, 0x234);
  pm_zone_set(1, 0x500, 0xe, -1);

  /* two descriptors fit, from the zone holding 180h */
  sqe_clear(sqe, 0x7a, 1);
  sqe[1] = 1;
  sqe[6] = READ_BUF;
  sqe[10] = 0x180;
  sqe[12] = (64 + 2 * 64) / 4 - 1;
  host_fill(READ_BUF, 4096, 23);
  expect("report", io(sqe), 0);
  expect("report count", pm_host_read32(READ_BUF), 15);
  expect("report count high", pm_host_read32(READ_BUF + 4), 0);
  expect("report first type and state", pm_host_read32(READ_BUF + 64) & 0xffff, 0x1002);
  expect("report first capacity", pm_host_read32(READ_BUF + 64 + 8), 0x100);
  expect("report first zslba", pm_host_read32(READ_BUF + 64 + 16), 0x100);
  expect("report first wp", pm_host_read32(READ_BUF + 64 + 24), 0x100);
  expect("report second state", pm_host_read32(READ_BUF + 128) & 0xffff, 0x4002);
  expect("report second wp", pm_host_read32(READ_BUF + 128 + 24), 0x234);
  expect("report ends at the buffer", pm_host_read32(READ_BUF + 192) != 0, 1);

  /* partial: the count is what fits, full zones only */
  sqe[13] = (5 << 8) | (1 << 16);
  sqe[10] = 0;
  expect("report full", io(sqe), 0);
  expect("report full count", pm_host_read32(READ_BUF), 1);
  expect("report full zslba", pm_host_read32(READ_BUF + 64 + 16), 0x500);
  expect("report full wp", pm_host_read32(READ_BUF + 64 + 24), 0x600);
  sqe[13] = 1;
  expect("extended report refused", io(sqe), 0x4002);
}

int main(void)
{
  test_crc();
  test_crc64();
  test_queues();
  test_features();
  test_io_checks();
  test_prp();
  test_metadata();
  test_protection();
  test_protection_more();
  test_small_build();
  test_media_errors();
  test_transfer_errors();
  test_sgl();
  test_sgl_faults();
  test_sgl_meta();
  test_abort();
  test_events();
  test_error_log();
  test_guard64_known();
  test_guard64_checks();
  test_guard64_layouts();
  test_fmt_readback();
  test_fmt_kept();
  test_dsm();
  test_read_pattern();
  test_write_fault_rule();
  test_tag_location();
  test_fw_commands();
  test_zone_decode();
  test_zone_remap();
  test_zone_guard64();
  test_zone_alloc();
  test_zone_writes();
  test_zone_management();
  test_zone_report();

  printf("model: %d passed, %d failed\n", passed, failed);
  return failed != 0;
}
