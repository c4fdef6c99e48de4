/* Coburg-NVMe register offsets for firmware (BAR0 and management CSR) */

#ifndef CBG_REGS_H
#define CBG_REGS_H

/* BAR0 controller registers */
#define CBG_BAR_CAP_LO                   0x0000u
#define CBG_BAR_CAP_HI                   0x0004u
#define CBG_BAR_VS                       0x0008u
#define CBG_BAR_INTMS                    0x000Cu
#define CBG_BAR_INTMC                    0x0010u
#define CBG_BAR_CC                       0x0014u
#define CBG_BAR_CSTS                     0x001Cu
#define CBG_BAR_AQA                      0x0024u
#define CBG_BAR_ASQ_LO                   0x0028u
#define CBG_BAR_ASQ_HI                   0x002Cu
#define CBG_BAR_ACQ_LO                   0x0030u
#define CBG_BAR_ACQ_HI                   0x0034u
#define CBG_BAR_DOORBELL                 0x1000u
#define CBG_BAR_DOORBELL_STRIDE          8u

/* Fixed BAR0 values */
#define CBG_BAR_CAP_LO_VALUE             0x1401FFFFu
#define CBG_BAR_CAP_HI_VALUE             0x0020u
#define CBG_BAR_VS_VALUE                 0x00020000u

/* Identify Controller SGLS for a block built with SGLs, 0 without them */
#define CBG_ID_CTRL_SGLS_VALUE           0x00050002u

/* Identification and global configuration */
#define CBG_CSR_ID                       0x0000u
#define CBG_CSR_VERSION                  0x0004u
#define CBG_CSR_SIZES0                   0x0008u
#define CBG_CSR_SIZES1                   0x000Cu
#define CBG_CSR_GLB_CTRL                 0x0010u
#define CBG_CSR_GLB_WRR                  0x0014u
#define CBG_CSR_INDEX_BASE_LO            0x0018u
#define CBG_CSR_INDEX_BASE_HI            0x001Cu
#define CBG_CSR_INDEX_BUCKETS            0x0020u
#define CBG_CSR_BLK_TABLE_LO             0x0024u
#define CBG_CSR_BLK_TABLE_HI             0x0028u
#define CBG_CSR_BLK_COUNT_LO             0x002Cu
#define CBG_CSR_BLK_COUNT_HI             0x0030u
#define CBG_CSR_RING_BASE_LO             0x0034u
#define CBG_CSR_RING_BASE_HI             0x0038u
#define CBG_CSR_RING_ENTRIES_LO          0x003Cu
#define CBG_CSR_RING_ENTRIES_HI          0x0040u
#define CBG_CSR_SLOT_POOL                0x0044u
#define CBG_CSR_SHARED_POOL              0x0048u
#define CBG_CSR_BUILD                    0x004Cu
#define CBG_CSR_ID_VALUE                 0x00434247u
#define CBG_CSR_VERSION_VALUE            0x00010000u

/* BUILD fields, bit positions and widths */
#define CBG_BUILD_SGL                    0u
#define CBG_BUILD_COMPRESS               1u
#define CBG_BUILD_ENGINES_LSB            8u
#define CBG_BUILD_ENGINES_W              8u
#define CBG_BUILD_TAGS_LSB               16u
#define CBG_BUILD_TAGS_W                 16u

/* Status and control */
#define CBG_CSR_STATUS                   0x0080u
#define CBG_CSR_SQ_COUNT_QID             0x0084u
#define CBG_CSR_SQ_COUNT                 0x0088u
#define CBG_CSR_CLEAN                    0x008Cu
#define CBG_CSR_RING_HEAD_LO             0x0090u
#define CBG_CSR_RING_HEAD_HI             0x0094u
#define CBG_CSR_RING_TAIL_LO             0x0098u
#define CBG_CSR_RING_TAIL_HI             0x009Cu
#define CBG_CSR_RING_LOAD_HEAD_LO        0x00A0u
#define CBG_CSR_RING_LOAD_HEAD_HI        0x00A4u
#define CBG_CSR_RING_LOAD_TAIL_LO        0x00A8u
#define CBG_CSR_RING_LOAD_TAIL_HI        0x00ACu
#define CBG_CSR_RING_LOAD                0x00B0u
#define CBG_CSR_EVENTS                   0x00C0u
#define CBG_CSR_EVENT_ENABLE             0x00C4u
#define CBG_CSR_CC                       0x00C8u
#define CBG_CSR_CSTS                     0x00CCu
#define CBG_CSR_AQA                      0x00D0u
#define CBG_CSR_ASQ_LO                   0x00D4u
#define CBG_CSR_ASQ_HI                   0x00D8u
#define CBG_CSR_ACQ_LO                   0x00DCu
#define CBG_CSR_ACQ_HI                   0x00E0u

/* Event bits, the low six in event_t order */
#define CBG_EVT_BAD_CQ_DOORBELL          0u
#define CBG_EVT_BAD_SQ_DOORBELL          1u
#define CBG_EVT_TABLE_FULL               2u
#define CBG_EVT_DRAM_ERROR               3u
#define CBG_EVT_CQE_ERROR                4u
#define CBG_EVT_FETCH_ERROR              5u
#define CBG_EVT_CC_WRITTEN               6u
#define CBG_EVT_DMA_DONE                 7u
#define CBG_EVT_SQE_PENDING              8u
#define CBG_EVT_CT_EARLY                 9u
#define CBG_EVENT_BITS                   10u

/* Mailbox */
#define CBG_CSR_MBOX_STATUS              0x0100u
#define CBG_CSR_SQE_SLOT                 0x0104u
#define CBG_CSR_SQE_POP                  0x0108u
#define CBG_CSR_CPL_SLOT                 0x0110u
#define CBG_CSR_CPL_DW0                  0x0114u
#define CBG_CSR_CPL_STATUS               0x0118u
#define CBG_CSR_CPL_DISCARD              0x011Cu
#define CBG_CSR_CPL_PUSH                 0x0120u
#define CBG_CSR_LINE_WRITE               0x0130u
#define CBG_CSR_LINE_READ                0x0134u
#define CBG_CSR_DMA_PRP1_LO              0x0140u
#define CBG_CSR_DMA_PRP1_HI              0x0144u
#define CBG_CSR_DMA_PRP2_LO              0x0148u
#define CBG_CSR_DMA_PRP2_HI              0x014Cu
#define CBG_CSR_DMA_CTRL                 0x0150u
#define CBG_CSR_DMA_START                0x0154u
#define CBG_CSR_DMA_STATUS               0x0158u
#define CBG_CSR_SQE_DWORD                0x0180u
#define CBG_CSR_LINE_DWORD               0x01C0u

/* Statistics, counter i at CsrStat + 8i, low word first */
#define CBG_CSR_STAT                     0x0200u
#define CBG_STAT_STRIDE                  8u
#define CBG_STAT_CHUNK_HELD              0u
#define CBG_STAT_MSIX_SENT               1u
#define CBG_STAT_BLOCK_FREED             2u
#define CBG_STAT_PIN_FAILED              3u
#define CBG_STAT_CAPACITY_EXCEEDED       4u
#define CBG_STAT_MEDIA_ERROR             5u
#define CBG_STAT_MEDIA_RETRY             6u
#define CBG_STAT_VERIFY_MISMATCH         7u
#define CBG_STAT_CHUNK_ZERO              8u
#define CBG_STAT_CHUNK_DUPLICATE         9u
#define CBG_STAT_CHUNK_UNIQUE            10u
#define CBG_STAT_CMD_ERROR               11u
#define CBG_STAT_CMD_DONE                12u
#define CBG_STAT_HELD_CYCLES             13u
#define CBG_STAT_CT_EARLY                14u

/* Per-domain table */
#define CBG_CSR_DOM                      0x0400u
#define CBG_DOM_STRIDE                   0x0020u
#define CBG_DOM_WEIGHT                   0x0000u
#define CBG_DOM_MSHR                     0x0004u
#define CBG_DOM_CT_UNIQUE                0x0008u
#define CBG_DOM_CT_DUP                   0x000Cu
#define CBG_DOM_CT_WAITED                0x0010u
#define CBG_DOM_CT_SHARE                 0x0014u
#define CBG_DOM_CT_EARLY                 0x0018u

/* Salted midstates, word w of domain d */
#define CBG_CSR_MIDSTATE                 0x0600u
#define CBG_MIDSTATE_STRIDE              0x0020u

/* Per-namespace table */
#define CBG_CSR_NS                       0x0800u
#define CBG_NS_STRIDE                    0x0040u
#define CBG_NS_CTRL                      0x0000u
#define CBG_NS_SIZE_LO                   0x0004u
#define CBG_NS_SIZE_HI                   0x0008u
#define CBG_NS_L2P_LO                    0x000Cu
#define CBG_NS_L2P_HI                    0x0010u
#define CBG_NS_SLOTS                     0x0014u
#define CBG_NS_FLOORS                    0x0018u
#define CBG_NS_WEIGHTS                   0x001Cu
#define CBG_NS_BYTE_RATE                 0x0020u
#define CBG_NS_BYTE_BURST                0x0024u
#define CBG_NS_CMD_RATE                  0x0028u
#define CBG_NS_CMD_BURST                 0x002Cu
#define CBG_NS_BYTE_TOKENS               0x0030u
#define CBG_NS_CMD_TOKENS                0x0034u

/* Queue tables, word w of queue q at base + 16q + 4w */
#define CBG_CSR_SQ_TABLE                 0x1000u
#define CBG_CSR_CQ_TABLE                 0x2000u
#define CBG_QUEUE_STRIDE                 16u

/* Indexed registers */
#define CBG_BAR_SQ_TAIL(q)        (CBG_BAR_DOORBELL + (q) * CBG_BAR_DOORBELL_STRIDE)
#define CBG_BAR_CQ_HEAD(q)        (CBG_BAR_DOORBELL + (q) * CBG_BAR_DOORBELL_STRIDE + 4u)
#define CBG_CSR_STAT_LO(i)        (CBG_CSR_STAT + (i) * CBG_STAT_STRIDE)
#define CBG_CSR_STAT_HI(i)        (CBG_CSR_STAT + (i) * CBG_STAT_STRIDE + 4u)
#define CBG_CSR_SQE_DWORD_N(i)    (CBG_CSR_SQE_DWORD + 4u * (i))
#define CBG_CSR_LINE_DWORD_N(i)   (CBG_CSR_LINE_DWORD + 4u * (i))
#define CBG_CSR_DOM_REG(d, r)     (CBG_CSR_DOM + (d) * CBG_DOM_STRIDE + (r))
#define CBG_CSR_MIDSTATE_WORD(d, w) (CBG_CSR_MIDSTATE + (d) * CBG_MIDSTATE_STRIDE + 4u * (w))
#define CBG_CSR_NS_REG(n, r)      (CBG_CSR_NS + (n) * CBG_NS_STRIDE + (r))
#define CBG_CSR_SQ_WORD(q, w)     (CBG_CSR_SQ_TABLE + (q) * CBG_QUEUE_STRIDE + 4u * (w))
#define CBG_CSR_CQ_WORD(q, w)     (CBG_CSR_CQ_TABLE + (q) * CBG_QUEUE_STRIDE + 4u * (w))

/* BUILD field values */
#define CBG_BUILD_FIELD(value, lsb, width) (((value) >> (lsb)) & ((1u << (width)) - 1u))
#define CBG_BUILD_HAS_SGL(value)  CBG_BUILD_FIELD(value, CBG_BUILD_SGL, 1u)
#define CBG_BUILD_ENGINES(value)  CBG_BUILD_FIELD(value, CBG_BUILD_ENGINES_LSB, CBG_BUILD_ENGINES_W)
#define CBG_BUILD_TAGS(value)     CBG_BUILD_FIELD(value, CBG_BUILD_TAGS_LSB, CBG_BUILD_TAGS_W)

#endif
