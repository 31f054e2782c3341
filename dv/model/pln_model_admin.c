#include "pln_model_int.h"

#define OPC_DELETE_SQ 0x00
#define OPC_CREATE_SQ 0x01
#define OPC_DELETE_CQ 0x04
#define OPC_CREATE_CQ 0x05
#define OPC_ABORT 0x08
#define OPC_SET_FEATURES 0x09
#define OPC_GET_FEATURES 0x0a
#define OPC_ASYNC_EVENT 0x0c

#define FID_ARBITRATION 0x01
#define FID_NUM_QUEUES 0x07
#define FID_INT_COALESCING 0x08
#define FID_INT_VEC_CONFIG 0x09

#define ARBITRATION_MASK 0xffffff07u
#define COALESCING_MASK 0x0000ffffu

/* QUEUE MANAGEMENT */
/* Parameter error locations, bit [10:8] and byte [7:0] in the SQE */
#define LOC_PRP1 0x0018
#define LOC_CDW10_LOW 0x0028
#define LOC_CDW10_HIGH 0x002a
#define LOC_SAVE 0x072b
#define LOC_CDW11_LOW 0x002c
#define LOC_CDW11_HIGH 0x002e

static int field_error(int status, int location)
{
  pm.error_location = location;
  return status;
}

static int io_qid_ok(uint32_t qid)
{
  return qid >= 1 && qid <= (uint32_t)pm.num_ioq;
}

static int queue_base_ok(const uint32_t *sqe, int pc)
{
  uint64_t base = sqe[6] | ((uint64_t)sqe[7] << 32);

  return pc && (base & 0xfff) == 0;
}

static int create_cq(const uint32_t *sqe)
{
  uint32_t qid = sqe[10] & 0xffff;
  uint32_t qsize = sqe[10] >> 16;
  uint32_t vector = sqe[11] >> 16;
  int ien = (sqe[11] >> 1) & 1;
  int pc = sqe[11] & 1;
  struct pm_cq *cq;

  if (!io_qid_ok(qid) || pm.cq[qid].exists)
    return field_error(PM_INVALID_QID, LOC_CDW10_LOW);
  if (qsize == 0 || qsize > PM_MQES)
    return field_error(PM_INVALID_QSIZE, LOC_CDW10_HIGH);
  if (!queue_base_ok(sqe, pc))
    return field_error(PM_INVALID_FIELD, pc ? LOC_PRP1 : LOC_CDW11_LOW);
  if (vector >= (uint32_t)pm.num_vec)
    return field_error(PM_INVALID_VECTOR, LOC_CDW11_HIGH);

  cq = &pm.cq[qid];
  cq->exists = 1;
  cq->size = (int)qsize + 1;
  cq->vector = (int)vector;
  cq->ien = ien;
  cq->base = sqe[6] | ((uint64_t)sqe[7] << 32);
  return PM_SUCCESS;
}

static int create_sq(const uint32_t *sqe)
{
  uint32_t qid = sqe[10] & 0xffff;
  uint32_t qsize = sqe[10] >> 16;
  uint32_t cqid = sqe[11] >> 16;
  int pc = sqe[11] & 1;
  struct pm_sq *sq;

  if (!io_qid_ok(qid) || pm.sq[qid].exists)
    return field_error(PM_INVALID_QID, LOC_CDW10_LOW);
  if (qsize == 0 || qsize > PM_MQES)
    return field_error(PM_INVALID_QSIZE, LOC_CDW10_HIGH);
  if (!queue_base_ok(sqe, pc))
    return field_error(PM_INVALID_FIELD, pc ? LOC_PRP1 : LOC_CDW11_LOW);
  if (!io_qid_ok(cqid) || !pm.cq[cqid].exists)
    return field_error(PM_CQ_INVALID, LOC_CDW11_HIGH);

  sq = &pm.sq[qid];
  sq->exists = 1;
  sq->size = (int)qsize + 1;
  sq->cqid = (int)cqid;
  sq->qprio = (sqe[11] >> 1) & 3;
  sq->base = sqe[6] | ((uint64_t)sqe[7] << 32);
  return PM_SUCCESS;
}

static int delete_sq(const uint32_t *sqe)
{
  uint32_t qid = sqe[10] & 0xffff;

  if (!io_qid_ok(qid) || !pm.sq[qid].exists)
    return field_error(PM_INVALID_QID, LOC_CDW10_LOW);
  pm.sq[qid].exists = 0;
  return PM_SUCCESS;
}

static int delete_cq(const uint32_t *sqe)
{
  uint32_t qid = sqe[10] & 0xffff;
  int sqid;

  if (!io_qid_ok(qid) || !pm.cq[qid].exists)
    return field_error(PM_INVALID_QID, LOC_CDW10_LOW);
  for (sqid = 1; sqid <= pm.num_ioq; sqid++)
    if (pm.sq[sqid].exists && pm.sq[sqid].cqid == (int)qid)
      return field_error(PM_INVALID_QDELETE, LOC_CDW10_LOW);
  pm.cq[qid].exists = 0;
  return PM_SUCCESS;
}

/* FEATURES */
static int hardware_feature(uint32_t fid)
{
  return fid == FID_ARBITRATION || fid == FID_NUM_QUEUES || fid == FID_INT_COALESCING ||
         fid == FID_INT_VEC_CONFIG;
}

static uint32_t queues_allocated(void)
{
  uint32_t count = (uint32_t)pm.num_ioq - 1;

  return (count << 16) | count;
}

int pm_feature_value(int fid, int vector)
{
  switch (fid) {
  case FID_ARBITRATION:
    return (int)pm.feat.arbitration;
  case FID_NUM_QUEUES:
    return (int)queues_allocated();
  case FID_INT_COALESCING:
    return (int)pm.feat.coalescing;
  case FID_INT_VEC_CONFIG:
    if (vector < 0 || vector >= PM_MAX_VEC)
      return 0;
    return (vector & 0xffff) | (pm.feat.vector_cd[vector] << 16);
  default:
    return 0;
  }
}

static int set_features(const uint32_t *sqe, uint32_t *dw0)
{
  uint32_t fid = sqe[10] & 0xff;
  int save = (sqe[10] >> 31) & 1;
  uint32_t value = sqe[11];

  if (!hardware_feature(fid))
    return pm_fw_command(1, sqe, dw0);
  if (save)
    return field_error(PM_FEAT_NOT_SAVEABLE, LOC_SAVE);

  switch (fid) {
  case FID_ARBITRATION:
    pm.feat.arbitration = value & ARBITRATION_MASK;
    break;
  case FID_NUM_QUEUES:
    if ((value & 0xffff) == 0xffff)
      return field_error(PM_INVALID_FIELD, LOC_CDW11_LOW);
    if ((value >> 16) == 0xffff)
      return field_error(PM_INVALID_FIELD, LOC_CDW11_HIGH);
    *dw0 = queues_allocated();
    break;
  case FID_INT_COALESCING:
    pm.feat.coalescing = value & COALESCING_MASK;
    break;
  case FID_INT_VEC_CONFIG: {
    uint32_t vector = value & 0xffff;
    int cd = (value >> 16) & 1;

    if (vector >= (uint32_t)pm.num_vec)
      return field_error(PM_INVALID_FIELD, LOC_CDW11_LOW);
    if (cd && vector == 0)
      return field_error(PM_INVALID_FIELD, LOC_CDW11_HIGH);
    pm.feat.vector_cd[vector] = cd;
    break;
  }
  }
  return PM_SUCCESS;
}

static int get_features(const uint32_t *sqe, uint32_t *dw0)
{
  uint32_t fid = sqe[10] & 0xff;
  uint32_t select = (sqe[10] >> 8) & 7;

  if (!hardware_feature(fid) || select != 0)
    return pm_fw_command(1, sqe, dw0);

  if (fid == FID_INT_VEC_CONFIG) {
    uint32_t vector = sqe[11] & 0xffff;

    if (vector >= (uint32_t)pm.num_vec)
      return field_error(PM_INVALID_FIELD, LOC_CDW11_LOW);
    *dw0 = (uint32_t)pm_feature_value((int)fid, (int)vector);
    return PM_SUCCESS;
  }
  *dw0 = (uint32_t)pm_feature_value((int)fid, 0);
  return PM_SUCCESS;
}

/* ADMIN COMMAND SET */
int pm_admin_command(const uint32_t *sqe, uint32_t *dw0)
{
  switch (sqe[0] & 0xff) {
  case OPC_DELETE_SQ:
    return delete_sq(sqe);
  case OPC_CREATE_SQ:
    return create_sq(sqe);
  case OPC_DELETE_CQ:
    return delete_cq(sqe);
  case OPC_CREATE_CQ:
    return create_cq(sqe);
  case OPC_ABORT:
    return pm_err_abort_command(sqe, dw0);
  case OPC_SET_FEATURES:
    return set_features(sqe, dw0);
  case OPC_GET_FEATURES:
    return get_features(sqe, dw0);
  case OPC_ASYNC_EVENT:
    return pm_err_aer_command(sqe, dw0);
  default:
    return pm_fw_command(1, sqe, dw0);
  }
}
