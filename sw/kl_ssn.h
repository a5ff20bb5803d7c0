/* Konya-LBIST streaming-scan network slots and host registers */

#ifndef KL_SSN_H
#define KL_SSN_H

#include <stdint.h>

/* Slot geometry */
#define KL_SSN_SLOT_WORDS           6u
#define KL_SSN_NODES                8u

/* Header fields */
#define KL_SSN_HDR_CREDIT_SHIFT     8u
#define KL_SSN_HDR_CREDIT_MASK      0xFF00u
#define KL_SSN_HDR_KIND_SHIFT       4u
#define KL_SSN_HDR_KIND_MASK        0x00F0u
#define KL_SSN_HDR_ADDR_MASK        0x000Fu
#define KL_SSN_HEADER(kind, addr) \
  ((uint16_t)((((kind) & 0xFu) << KL_SSN_HDR_KIND_SHIFT) | ((addr) & 0xFu)))

/* Slot kinds */
#define KL_SSN_KIND_EMPTY           0x0u
#define KL_SSN_KIND_SEED            0x1u
#define KL_SSN_KIND_WRITE           0x2u
#define KL_SSN_KIND_READ            0x3u
#define KL_SSN_KIND_COLLECT         0x4u
#define KL_SSN_KIND_CONFIG          0x5u
#define KL_SSN_KIND_FLUSH           0x6u
#define KL_SSN_KIND_RESULT          0x8u
#define KL_SSN_KIND_SIGNATURE       0x9u
#define KL_SSN_KIND_ERROR           0xAu

/* Addresses */
#define KL_SSN_ADDR_NODE(k)         ((k) & 0x7u)
#define KL_SSN_ADDR_GROUP(g)        (0x8u + ((g) & 0x7u))
#define KL_SSN_ADDR_HOST            0xFu
#define KL_SSN_ADDR_FREE            0xFu

/* COLLECT tag */
#define KL_SSN_COLLECT_TAG(first, count) \
  ((uint16_t)((((count) - 1u) & 0x3Fu) << 6 | ((first) & 0x3Fu)))

/* RESULT and SIGNATURE tags */
#define KL_SSN_TAG_ANSWER(tag)      (((tag) >> 14) & 0x3u)
#define KL_SSN_TAG_CODE(tag)        (((tag) >> 12) & 0x3u)
#define KL_SSN_TAG_REG_ADDR(tag)    ((tag) & 0xFFFu)
#define KL_SSN_TAG_INTERVAL(tag)    ((tag) & 0x3Fu)

#define KL_SSN_ANSWER_WRITE         0u
#define KL_SSN_ANSWER_READ          1u
#define KL_SSN_ANSWER_CONFIG        2u
#define KL_SSN_ANSWER_FLUSH         3u

#define KL_SSN_CODE_OK              0u
#define KL_SSN_CODE_SLVERR          1u
#define KL_SSN_CODE_DROPPED         2u
#define KL_SSN_CODE_TIMEOUT         3u

/* ERROR tag */
#define KL_SSN_ERR_CODE(tag)        (((tag) >> 12) & 0xFu)
#define KL_SSN_ERR_KIND(tag)        (((tag) >> 4) & 0xFu)
#define KL_SSN_ERR_ADDR(tag)        ((tag) & 0xFu)

#define KL_SSN_ERR_UNKNOWN_KIND     1u
#define KL_SSN_ERR_BAD_ADDRESS      2u
#define KL_SSN_ERR_HOST_TIMEOUT     3u
#define KL_SSN_ERR_STRAY            4u
#define KL_SSN_ERR_SEED_LOST        5u
#define KL_SSN_ERR_SEED_TIMEOUT     6u
#define KL_SSN_ERR_SEED_FLUSHED     7u

/* Node settings, the tag of a CONFIG */
#define KL_SSN_SET_WAIT_LIMIT       0x0000u
#define KL_SSN_SET_GAP              0x0001u
#define KL_SSN_WAIT_LIMIT_RESET     4096u
#define KL_SSN_GAP_RESET            8u

/* Host registers, the tag of a WRITE or READ to KL_SSN_ADDR_HOST */
#define KL_SSN_REG_ID               0x000u
#define KL_SSN_REG_FLAGS            0x004u
#define KL_SSN_REG_FRAMING_COUNT    0x008u
#define KL_SSN_REG_WAIT_LIMIT       0x00Cu
#define KL_SSN_REG_CREDITS          0x010u
#define KL_SSN_REG_OWING            0x014u
#define KL_SSN_REG_NODES            0x018u

#define KL_SSN_ID_VALUE             0x4B530102u
#define KL_SSN_WAIT_LIMIT_DEFAULT   0x10000u

/* FLAGS bits */
#define KL_SSN_FLAG_FRAMING         (1u << 0)
#define KL_SSN_FLAG_UNKNOWN_KIND    (1u << 1)
#define KL_SSN_FLAG_BAD_ADDRESS     (1u << 2)
#define KL_SSN_FLAG_HOST_TIMEOUT    (1u << 3)
#define KL_SSN_FLAG_STRAY           (1u << 4)

/* CREDITS and NODES fields */
#define KL_SSN_CREDITS_OF(value, k) (((value) >> (2u * (k))) & 0x3u)
#define KL_SSN_NODES_COUNT(value)   ((value) & 0xFu)
#define KL_SSN_NODES_GROUP(value, k) (((value) >> (8u + 3u * (k))) & 0x7u)

#endif /* KL_SSN_H */
