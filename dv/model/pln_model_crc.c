#include "pln_model_int.h"

/* CRC-64/NVME */
#define CRC64_POLY 0xAD93D23594C93659ull
#define CRC64_INIT 0xFFFFFFFFFFFFFFFFull
#define CRC64_XOROUT 0xFFFFFFFFFFFFFFFFull

/* The input and output are reflected, so the register is kept reflected and
   shifts right against the reflected polynomial. */
static uint64_t reflect64(uint64_t value)
{
  uint64_t result = 0;
  int bit;

  for (bit = 0; bit < 64; bit++)
    if (value & (1ull << bit))
      result |= 1ull << (63 - bit);
  return result;
}

long long pm_crc64_start(void)
{
  return (long long)CRC64_INIT;
}

long long pm_crc64_byte(long long crc, int data)
{
  uint64_t poly = reflect64(CRC64_POLY);
  uint64_t reg = (uint64_t)crc ^ (uint8_t)data;
  int bit;

  for (bit = 0; bit < 8; bit++)
    reg = (reg & 1) ? (reg >> 1) ^ poly : reg >> 1;
  return (long long)reg;
}

long long pm_crc64_final(long long crc)
{
  return (long long)((uint64_t)crc ^ CRC64_XOROUT);
}

uint64_t pm_crc64_update(uint64_t crc, const uint8_t *bytes, size_t len)
{
  size_t i;

  for (i = 0; i < len; i++)
    crc = (uint64_t)pm_crc64_byte((long long)crc, bytes[i]);
  return crc;
}

uint64_t pm_crc64(const uint8_t *bytes, size_t len)
{
  return (uint64_t)pm_crc64_final((long long)pm_crc64_update(CRC64_INIT, bytes, len));
}
