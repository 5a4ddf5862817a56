/* Solstice-TCAM register map and command encodings. */
#ifndef SOL_TCAM_REGS_H
#define SOL_TCAM_REGS_H

/* REGISTERS */
#define SOL_ID                  0x0000u
#define SOL_ID_VALUE            0x534F4C54u
#define SOL_CONFIG              0x0004u
#define SOL_STATUS              0x0008u
#define SOL_STATUS_INIT_DONE    (1u << 0)
#define SOL_STATUS_CMD_BUSY     (1u << 1)
#define SOL_SEQ                 0x000Cu
#define SOL_IRQ_STATUS          0x0010u
#define SOL_IRQ_ENABLE          0x0014u
#define SOL_IRQ_TEST            0x0018u
#define SOL_ERR_INJECT          0x001Cu
#define SOL_TABLE_MODES         0x0020u
#define SOL_VERSION             0x0024u
#define SOL_VERSION_MINOR_SHIFT 0
#define SOL_VERSION_MINOR_MASK  (0xFFu << 0)
#define SOL_VERSION_MAJOR_SHIFT 8
#define SOL_VERSION_MAJOR_MASK  (0xFFu << 8)
#define SOL_VERSION_VALUE       0x00000101u
#define SOL_SCRUB_CTRL          0x0030u
#define SOL_SCRUB_BANK_EN       (1u << 0)
#define SOL_SCRUB_SHADOW_EN     (1u << 1)
#define SOL_SCRUB_PASSES        0x0034u
#define SOL_PARITY_ERR_CNT      0x0038u
#define SOL_PARITY_ERR_SLOT     0x003Cu
#define SOL_BANK_MAP(k)         (0x0040u + 4u * (k))
#define SOL_VALID_COUNT(b)      (0x0080u + 4u * (b))
#define SOL_LOOKUP_CNT(t)       (0x0100u + 16u * (t))
#define SOL_HIT_CNT(t)          (0x0104u + 16u * (t))
#define SOL_UPDATE_CNT(t)       (0x0108u + 16u * (t))
#define SOL_AD_CORR_CNT         0x0140u
#define SOL_AD_UNCORR_CNT       0x0144u
#define SOL_CMD_ERR_CNT         0x0148u
#define SOL_SHADOW_ERR_CNT      0x014Cu
#define SOL_AD_ERR_SLOT         0x0150u
#define SOL_SHADOW_ERR_SLOT     0x0154u
#define SOL_REFRESH_DROP_CNT    0x0158u
#define SOL_CNT_SEL             0x0160u
#define SOL_CNT_SEL_ID_MASK     0xFFFu
#define SOL_CNT_SEL_KIND_ACL    (1u << 16)
#define SOL_CNT_CMD             0x0164u
#define SOL_CNT_CMD_READ        (1u << 0)
#define SOL_CNT_CMD_READ_CLEAR  (1u << 1)
#define SOL_CNT_CMD_CLEAR_KIND  (1u << 2)
#define SOL_CNT_STATUS          0x0168u
#define SOL_CNT_STATUS_BUSY     (1u << 0)
#define SOL_CNT_STATUS_DONE     (1u << 1)
#define SOL_CNT_STATUS_ERROR    (1u << 2)
#define SOL_CNT_BOUNDARY        0x016Cu
#define SOL_CNT_PKT_LO          0x0170u
#define SOL_CNT_PKT_HI          0x0174u
#define SOL_CNT_BYTE_LO         0x0178u
#define SOL_CNT_BYTE_HI         0x017Cu
#define SOL_CNT_ERR_CNT         0x0180u
#define SOL_CNT_ERR_SLOT        0x0184u
#define SOL_RANGE(i)            (0x0200u + 4u * (i))
#define SOL_PROFILE(p, w)       (0x0400u + 64u * (p) + 4u * (w))
#define SOL_HIT(k)              (0x1000u + 4u * (k))

/* Interrupt causes */
#define SOL_IRQ_AD_CORRECTED      (1u << 0)
#define SOL_IRQ_AD_UNCORRECTABLE  (1u << 1)
#define SOL_IRQ_SHADOW_ERROR      (1u << 2)
#define SOL_IRQ_CMD_ERROR         (1u << 3)
#define SOL_IRQ_PARITY            (1u << 4)
#define SOL_IRQ_SHADOW_CORRECTED  (1u << 5)
#define SOL_IRQ_CNT_UNCORRECTABLE (1u << 6)

/* Error injection fields */
#define SOL_INJECT_AD(n)        ((n) & 0x3u)
#define SOL_INJECT_SHADOW(n)    (((n) & 0x3u) << 2)
#define SOL_INJECT_PARITY       (1u << 4)
#define SOL_INJECT_CNT(n)       (((n) & 0x3u) << 5)
#define SOL_INJECT_CNT_COPY1    (1u << 7)
#define SOL_INJECT_CNT_COPY2    (1u << 8)

/* Profile word 0 */
#define SOL_PROF0_ROUTE_EN      (1u << 0)
#define SOL_PROF0_ROUTE_V6      (1u << 1)
#define SOL_PROF0_ACL_EN        (1u << 2)
#define SOL_PROF0_ACL_V6        (1u << 3)
#define SOL_PROF0_VRF_OFS(o)    (((o) & 0x1Fu) << 8)
#define SOL_PROF0_ADDR_OFS(o)   (((o) & 0x1Fu) << 16)
#define SOL_PROF0_SPORT_OFS(o)  (((o) & 0x1Fu) << 24)

/* ACL key byte sources */
#define SOL_BSEL_SRC_RANGE_HI   32u
#define SOL_BSEL_SRC_RANGE_LO   33u
#define SOL_BSEL_DST_RANGE_HI   34u
#define SOL_BSEL_DST_RANGE_LO   35u
#define SOL_BSEL_PROFILE        36u
#define SOL_BSEL_ZERO           63u

/* TABLES */
#define SOL_TABLE_R4            0u
#define SOL_TABLE_R6            1u
#define SOL_TABLE_A4            2u
#define SOL_TABLE_A6            3u
#define SOL_BANK_DEST_NONE      4u

/* COMMANDS */
#define SOL_OP_ROUTE_INSERT     0x01u
#define SOL_OP_ROUTE_DELETE     0x02u
#define SOL_OP_ACL_INSERT       0x03u
#define SOL_OP_ACL_DELETE       0x04u
#define SOL_OP_SLOT_WRITE       0x05u
#define SOL_OP_BANK_MOVE        0x06u
#define SOL_OP_TABLE_MODE       0x07u
#define SOL_OP_HIT_QUERY        0x08u

/* Completion status */
#define SOL_ST_OK               0x00u
#define SOL_ST_TABLE_FULL       0x01u
#define SOL_ST_KEY_MISSING      0x02u
#define SOL_ST_MALFORMED        0x03u
#define SOL_ST_SHADOW_ERROR     0x04u

#endif
