/* Arneb-ATTN register interface */

#ifndef ARN_REGS_H
#define ARN_REGS_H

#include <stddef.h>
#include <stdint.h>

#if defined(__BYTE_ORDER__) && (__BYTE_ORDER__ != __ORDER_LITTLE_ENDIAN__)
#error "The descriptor and record layouts below need a little-endian host"
#endif

/* Identification */
#define ARN_ID_VALUE 0x41524E42u
#define ARN_VERSION_VALUE 0x00010000u
#define ARN_VERSION_MAJOR_SHIFT 16
#define ARN_VERSION_MAJOR_MASK 0xFFFF0000u
#define ARN_VERSION_MINOR_SHIFT 0
#define ARN_VERSION_MINOR_MASK 0x0000FFFFu

/* Sizes */
#define ARN_NUM_SEQ 256u
#define ARN_NUM_RINGS 4u
#define ARN_MAX_LAYERS 64u
#define ARN_MAX_KV_HEADS 16u
#define ARN_MAX_QUERY_HEADS 16u
#define ARN_HEAD_DIM 128u
#define ARN_HZ_ENTRIES 64u
#define ARN_MAX_POS 0x1FFFFFu
#define ARN_TOKENS_PER_PAGE 32u
#define ARN_MAX_WINDOW 32768u
#define ARN_MAX_SINKS 64u
#define ARN_CHUNK_LIMIT 256u

/* Global registers */
#define ARN_REG_ID 0x0000u
#define ARN_REG_VERSION 0x0004u
#define ARN_REG_CTRL 0x0008u
#define ARN_REG_STATUS 0x000Cu
#define ARN_REG_EPOCH 0x0010u
#define ARN_REG_KV_BASE_LO 0x0014u
#define ARN_REG_KV_BASE_HI 0x0018u
#define ARN_REG_PAGE_CFG 0x001Cu
#define ARN_REG_NUM_LAYERS 0x0020u
#define ARN_REG_POOL_LOCAL_SIZE 0x0024u
#define ARN_REG_POOL_GLOBAL_SIZE 0x0028u
#define ARN_REG_POOL_LOCAL_FREE 0x002Cu
#define ARN_REG_POOL_GLOBAL_FREE 0x0030u
#define ARN_REG_POOL_LOCAL_COMMITTED 0x0034u
#define ARN_REG_MAX_CHUNK 0x0038u
#define ARN_REG_ERR_STATUS 0x0040u
#define ARN_REG_ERR_ENABLE 0x0044u
#define ARN_REG_ERR_LOG0 0x0048u
#define ARN_REG_ERR_LOG1 0x004Cu

/* CTRL */
#define ARN_CTRL_ENABLE_SHIFT 0
#define ARN_CTRL_ENABLE_MASK 0x00000001u
#define ARN_CTRL_POOL_INIT_SHIFT 1
#define ARN_CTRL_POOL_INIT_MASK 0x00000002u

/* STATUS */
#define ARN_STATUS_POOL_READY_SHIFT 0
#define ARN_STATUS_POOL_READY_MASK 0x00000001u
#define ARN_STATUS_INIT_BUSY_SHIFT 1
#define ARN_STATUS_INIT_BUSY_MASK 0x00000002u
#define ARN_STATUS_COMMIT_BUSY_SHIFT 2
#define ARN_STATUS_COMMIT_BUSY_MASK 0x00000004u
#define ARN_STATUS_IDLE_SHIFT 3
#define ARN_STATUS_IDLE_MASK 0x00000008u
#define ARN_STATUS_REMAP_BUSY_SHIFT 4
#define ARN_STATUS_REMAP_BUSY_MASK 0x00000010u

/* EPOCH */
#define ARN_EPOCH_SHIFT 0
#define ARN_EPOCH_MASK 0x0000FFFFu

/* KV_BASE, 16 KB aligned */
#define ARN_KV_BASE_ALIGN 0x4000u
#define ARN_KV_BASE_HI_MASK 0x0000FFFFu

/* PAGE_CFG */
#define ARN_PAGE_CFG_PAGE_16K_SHIFT 0
#define ARN_PAGE_CFG_PAGE_16K_MASK 0x00000001u
#define ARN_PAGE_CFG_BT_TABLE_LOG2_SHIFT 8
#define ARN_PAGE_CFG_BT_TABLE_LOG2_MASK 0x00001F00u
#define ARN_BT_TABLE_LOG2_MIN 8u
#define ARN_BT_TABLE_LOG2_MAX 20u

/* NUM_LAYERS */
#define ARN_NUM_LAYERS_SHIFT 0
#define ARN_NUM_LAYERS_MASK 0x0000007Fu

/* Pool sizes and counts */
#define ARN_POOL_COUNT_SHIFT 0
#define ARN_POOL_COUNT_MASK 0x0001FFFFu

/* ERR_STATUS and ERR_ENABLE */
#define ARN_ERR_BIT(status) (1u << (status))
#define ARN_ERR_RING_HALT_SHIFT 16
#define ARN_ERR_RING_HALT_MASK 0x00010000u
#define ARN_ERR_SHADOW_DROP_SHIFT 17
#define ARN_ERR_SHADOW_DROP_MASK 0x00020000u
#define ARN_ERR_REMAP_SHIFT 18
#define ARN_ERR_REMAP_MASK 0x00040000u
#define ARN_ERR_STATUS_MASK 0x00070FF8u

/* ERR_LOG0, any write clears the log */
#define ARN_ERR_LOG0_CODE_SHIFT 0
#define ARN_ERR_LOG0_CODE_MASK 0x000000FFu
#define ARN_ERR_LOG0_OPCODE_SHIFT 8
#define ARN_ERR_LOG0_OPCODE_MASK 0x0000FF00u
#define ARN_ERR_LOG0_SEQ_SHIFT 16
#define ARN_ERR_LOG0_SEQ_MASK 0x00FF0000u
#define ARN_ERR_LOG0_RING_SHIFT 24
#define ARN_ERR_LOG0_RING_MASK 0x03000000u
#define ARN_ERR_LOG0_VALID_SHIFT 31
#define ARN_ERR_LOG0_VALID_MASK 0x80000000u
#define ARN_ERR_LOG0_CODE_SHADOW_DROP 0x11u

/* Ring registers */
#define ARN_REG_RING_BASE 0x0100u
#define ARN_REG_RING_STRIDE 0x0040u
#define ARN_RING_REG(ring, offset) \
  (ARN_REG_RING_BASE + ARN_REG_RING_STRIDE * (uint32_t)(ring) + (offset))

#define ARN_RING_SQ_BASE_LO 0x00u
#define ARN_RING_SQ_BASE_HI 0x04u
#define ARN_RING_SIZE 0x08u
#define ARN_RING_SQ_TAIL 0x0Cu
#define ARN_RING_SQ_HEAD 0x10u
#define ARN_RING_CQ_BASE_LO 0x14u
#define ARN_RING_CQ_BASE_HI 0x18u
#define ARN_RING_CQ_HEAD 0x1Cu
#define ARN_RING_CQ_TAIL 0x20u
#define ARN_RING_CTRL 0x24u
#define ARN_RING_STATUS 0x28u

#define ARN_SQ_BASE_ALIGN 64u
#define ARN_CQ_BASE_ALIGN 32u
#define ARN_RING_BASE_HI_MASK 0x0000FFFFu
#define ARN_RING_INDEX_MASK 0x0000FFFFu

/* RING_SIZE */
#define ARN_RING_SIZE_LOG2_SHIFT 0
#define ARN_RING_SIZE_LOG2_MASK 0x0000000Fu
#define ARN_RING_SIZE_LOG2_MIN 2u
#define ARN_RING_SIZE_LOG2_MAX 12u

/* RING_CTRL */
#define ARN_RING_CTRL_ENABLE_SHIFT 0
#define ARN_RING_CTRL_ENABLE_MASK 0x00000001u
#define ARN_RING_CTRL_RESET_SHIFT 1
#define ARN_RING_CTRL_RESET_MASK 0x00000002u
#define ARN_RING_CTRL_WEIGHT_SHIFT 8
#define ARN_RING_CTRL_WEIGHT_MASK 0x00000F00u

/* RING_STATUS */
#define ARN_RING_STATUS_HALTED_SHIFT 0
#define ARN_RING_STATUS_HALTED_MASK 0x00000001u
#define ARN_RING_STATUS_HALT_CODE_SHIFT 8
#define ARN_RING_STATUS_HALT_CODE_MASK 0x0000FF00u

/* Layer table, shadow */
#define ARN_REG_LAYER_BASE 0x1000u
#define ARN_REG_LAYER_STRIDE 0x0010u
#define ARN_LAYER_REG(layer, offset) \
  (ARN_REG_LAYER_BASE + ARN_REG_LAYER_STRIDE * (uint32_t)(layer) + (offset))

#define ARN_LAYER_CFG 0x0u
#define ARN_LAYER_WINDOW 0x4u
#define ARN_LAYER_SM_SCALE 0x8u

#define ARN_LAYER_CFG_KIND_SHIFT 0
#define ARN_LAYER_CFG_KIND_MASK 0x00000001u
#define ARN_LAYER_CFG_FMT_SHIFT 1
#define ARN_LAYER_CFG_FMT_MASK 0x00000002u
#define ARN_LAYER_CFG_KV_HEADS_SHIFT 4
#define ARN_LAYER_CFG_KV_HEADS_MASK 0x000001F0u
#define ARN_LAYER_CFG_SINKS_SHIFT 16
#define ARN_LAYER_CFG_SINKS_MASK 0x007F0000u
#define ARN_LAYER_WINDOW_SHIFT 0
#define ARN_LAYER_WINDOW_MASK 0x0000FFFFu

#define ARN_KIND_GLOBAL 0u
#define ARN_KIND_LOCAL 1u
#define ARN_FMT_BF16 0u
#define ARN_FMT_FP8 1u

/* Scale table, shadow and not reset */
#define ARN_REG_SCALE_BASE 0x2000u
#define ARN_SCALE_REG(layer, kv_head) \
  (ARN_REG_SCALE_BASE + 8u * (16u * (uint32_t)(layer) + (uint32_t)(kv_head)))
#define ARN_SCALE_K 0x0u
#define ARN_SCALE_V 0x4u

/* Opcodes */
#define ARN_OP_NOP 0x00u
#define ARN_OP_JOB 0x01u
#define ARN_OP_OPEN 0x02u
#define ARN_OP_FORK 0x03u
#define ARN_OP_CLOSE 0x04u
#define ARN_OP_ABORT 0x05u
#define ARN_OP_POOL_RESIZE 0x06u
#define ARN_OP_COMMIT 0x07u

/* Status codes */
#define ARN_ST_OK 0x00u
#define ARN_ST_RETRY 0x01u
#define ARN_ST_ABORTED 0x02u
#define ARN_ST_SEQ_NOT_OPEN 0x03u
#define ARN_ST_BAD_PARAM 0x04u
#define ARN_ST_BT_INVALID 0x05u
#define ARN_ST_READ_ERR 0x06u
#define ARN_ST_WRITE_ERR 0x07u
#define ARN_ST_CONFIG_INVALID 0x08u
#define ARN_ST_SEQ_FAULTED 0x09u
#define ARN_ST_SEQ_STATE 0x0Au
#define ARN_ST_BAD_OPCODE 0x0Bu

/* POOL_RESIZE argument */
#define ARN_RESIZE_PAGES_SHIFT 0
#define ARN_RESIZE_PAGES_MASK 0x7FFFFFFFu
#define ARN_RESIZE_DIR_SHIFT 31
#define ARN_RESIZE_DIR_MASK 0x80000000u
#define ARN_RESIZE_LOCAL_TO_GLOBAL 0u
#define ARN_RESIZE_GLOBAL_TO_LOCAL 1u

/* Descriptor, 64 B */
struct arn_desc {
  uint8_t opcode;
  uint8_t num_heads;
  uint8_t layer;
  uint8_t kv_head;
  uint32_t tag;
  uint16_t seq;
  uint16_t seq2;
  uint32_t arg;
  uint64_t addr0;
  uint64_t addr1;
  uint64_t addr2;
  uint64_t addr3;
  uint16_t chunk;
  uint8_t reserved[14];
} __attribute__((packed));

/* Completion record, 32 B */
struct arn_cpl_rec {
  uint8_t status;
  uint8_t opcode;
  uint8_t flags;
  uint8_t ring;
  uint32_t tag;
  uint16_t seq;
  uint16_t epoch;
  uint32_t arg;
  uint32_t pages_read;
  uint16_t pages_new;
  uint16_t pages_freed;
  uint8_t reserved[8];
} __attribute__((packed));

#define ARN_DESC_BYTES 64u
#define ARN_CPL_REC_BYTES 32u
#define ARN_CPL_FLAG_PHASE_MASK 0x01u

/* Check layouts */
#ifdef __cplusplus
#define ARN_STATIC_ASSERT(cond, text) static_assert(cond, text)
#else
#define ARN_STATIC_ASSERT(cond, text) _Static_assert(cond, text)
#endif

ARN_STATIC_ASSERT(sizeof(struct arn_desc) == ARN_DESC_BYTES, "descriptor size");
ARN_STATIC_ASSERT(offsetof(struct arn_desc, tag) == 4, "descriptor tag");
ARN_STATIC_ASSERT(offsetof(struct arn_desc, seq) == 8, "descriptor seq");
ARN_STATIC_ASSERT(offsetof(struct arn_desc, arg) == 12, "descriptor arg");
ARN_STATIC_ASSERT(offsetof(struct arn_desc, addr0) == 16, "descriptor addr0");
ARN_STATIC_ASSERT(offsetof(struct arn_desc, addr3) == 40, "descriptor addr3");
ARN_STATIC_ASSERT(offsetof(struct arn_desc, chunk) == 48, "descriptor chunk");
ARN_STATIC_ASSERT(offsetof(struct arn_desc, reserved) == 50, "descriptor end");
ARN_STATIC_ASSERT(sizeof(struct arn_cpl_rec) == ARN_CPL_REC_BYTES, "record size");
ARN_STATIC_ASSERT(offsetof(struct arn_cpl_rec, tag) == 4, "record tag");
ARN_STATIC_ASSERT(offsetof(struct arn_cpl_rec, epoch) == 10, "record epoch");
ARN_STATIC_ASSERT(offsetof(struct arn_cpl_rec, arg) == 12, "record arg");
ARN_STATIC_ASSERT(offsetof(struct arn_cpl_rec, pages_read) == 16, "record pages");
ARN_STATIC_ASSERT(offsetof(struct arn_cpl_rec, pages_freed) == 22, "record freed");
ARN_STATIC_ASSERT(offsetof(struct arn_cpl_rec, reserved) == 24, "record end");

/* Block-table entry */
#define ARN_BT_VALID_SHIFT 31
#define ARN_BT_VALID_MASK 0x80000000u
#define ARN_BT_LPAGE_SHIFT 17
#define ARN_BT_LPAGE_MASK 0x7FFE0000u
#define ARN_BT_PAGE_SHIFT 0
#define ARN_BT_PAGE_MASK 0x0001FFFFu

/* Local table layout and header */
#define ARN_BT_LOCAL_HEADER 0u
#define ARN_BT_LOCAL_SINK0 1u
#define ARN_BT_LOCAL_SINK1 2u
#define ARN_BT_LOCAL_RING 3u
#define ARN_BT_HDR_VALID_SHIFT 31
#define ARN_BT_HDR_VALID_MASK 0x80000000u
#define ARN_BT_HDR_RING_LEN_SHIFT 16
#define ARN_BT_HDR_RING_LEN_MASK 0x07FF0000u
#define ARN_BT_HDR_NEWEST_HI_SHIFT 11
#define ARN_BT_HDR_NEWEST_HI_MASK 0x00001800u
#define ARN_BT_HDR_NEWEST_SHIFT 0
#define ARN_BT_HDR_NEWEST_MASK 0x000007FFu

/* Block-table address of a (layer, kv_head) table */
#define ARN_BT_TABLE_ADDR(base, layer, kv_head, table_log2) \
  ((uint64_t)(base) +                                     \
   ((uint64_t)(16u * (uint32_t)(layer) + (uint32_t)(kv_head)) << (table_log2)))

/* Ring length of a local table */
#define ARN_RING_LEN(window) (((uint32_t)(window) + 31u) / 32u + 1u)

/* Page layout */
#define ARN_PAGE_BYTES_8K 0x2000u
#define ARN_PAGE_BYTES_16K 0x4000u
#define ARN_ROW_BYTES_BF16 256u
#define ARN_ROW_BYTES_FP8 128u
#define ARN_K_ROW_OFFSET(row, row_bytes) ((uint32_t)(row) * (row_bytes))
#define ARN_V_ROW_OFFSET(row, row_bytes) \
  (32u * (row_bytes) + (uint32_t)(row) * (row_bytes))

#endif
