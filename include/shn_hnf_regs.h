/* Serchio-HNF register map: byte offsets on the APB port and field masks */
#ifndef SHN_HNF_REGS_H
#define SHN_HNF_REGS_H

/* Identity */
#define SHN_ID                    0x0000u
#define SHN_ID_VALUE              0x53484E46u
#define SHN_VERSION               0x0004u
#define SHN_VERSION_VALUE         0x00000009u
#define SHN_VERSION_MINOR_MASK    0x000000FFu
#define SHN_VERSION_MAJOR_MASK    0x0000FF00u
#define SHN_VERSION_MAJOR_SHIFT   8
#define SHN_NODE                  0x0008u
#define SHN_NODE_ID_MASK          0x0000007Fu
#define SHN_SIZES                 0x000Cu
#define SHN_SIZES_SLC_SET_W_MASK  0x0000001Fu
#define SHN_SIZES_SF_SET_W_MASK   0x00001F00u
#define SHN_SIZES_SF_SET_W_SHIFT  8
#define SHN_SIZES_SLC_WAYS_MASK   0x001F0000u
#define SHN_SIZES_SLC_WAYS_SHIFT  16
#define SHN_SIZES_TRACKERS_MASK   0x7F000000u
#define SHN_SIZES_TRACKERS_SHIFT  24

/* Control */
#define SHN_CTRL                  0x0010u
#define SHN_CTRL_DMT_EN           0x00000001u
#define SHN_CTRL_DCT_EN           0x00000002u
#define SHN_CTRL_INSTR_ALLOC_EN   0x00000004u
#define SHN_CTRL_SCRUB_EN         0x00000008u
#define SHN_CTRL_CG_HOLD_MASK     0x00000F00u
#define SHN_CTRL_CG_HOLD_SHIFT    8
#define SHN_SCRUB_INTERVAL        0x0014u
#define SHN_SCRUB_INTERVAL_MASK   0x0000FFFFu
#define SHN_STARVE_THRESH         0x0018u
#define SHN_STARVE_THRESH_MASK    0x0000FFFFu
#define SHN_FLUSH_RATE            0x001Cu
#define SHN_FLUSH_RATE_MASK       0x000000FFu
#define SHN_BW_WINDOW             0x0020u
#define SHN_BW_WINDOW_MASK        0x0000FFFFu
#define SHN_PWR_UP_DELAY          0x0024u
#define SHN_PWR_UP_DELAY_MASK     0x0000FFFFu

/* Way-group power */
#define SHN_WAYGRP_CTRL           0x0028u
#define SHN_WAYGRP_CTRL_OFF_REQ_MASK 0x0000000Fu
#define SHN_WAYGRP_STATUS         0x002Cu
#define SHN_WAYGRP_STATUS_OFF_MASK   0x0000000Fu
#define SHN_WAYGRP_STATUS_BUSY_MASK  0x000000F0u
#define SHN_WAYGRP_STATUS_BUSY_SHIFT 4
#define SHN_STATUS                0x0030u
#define SHN_STATUS_INIT_DONE      0x00000001u

/* Memory map, eight regions */
#define SHN_MMAP_REGIONS          8
#define SHN_MMAP(r)               (0x0100u + 0x20u * (r))
#define SHN_MMAP_BASE_LO(r)       (SHN_MMAP(r) + 0x00u)
#define SHN_MMAP_BASE_HI(r)       (SHN_MMAP(r) + 0x04u)
#define SHN_MMAP_LIMIT_LO(r)      (SHN_MMAP(r) + 0x08u)
#define SHN_MMAP_LIMIT_HI(r)      (SHN_MMAP(r) + 0x0Cu)
#define SHN_MMAP_CTRL(r)          (SHN_MMAP(r) + 0x10u)
#define SHN_MMAP_ADDR_LO_MASK     0xFFFFF000u
#define SHN_MMAP_ADDR_HI_MASK     0x0000FFFFu
#define SHN_MMAP_CTRL_VALID       0x00000001u
#define SHN_MMAP_CTRL_FIRST_NODE_MASK  0x00000070u
#define SHN_MMAP_CTRL_FIRST_NODE_SHIFT 4
#define SHN_MMAP_CTRL_NODE_CNT_MASK    0x00000300u
#define SHN_MMAP_CTRL_NODE_CNT_SHIFT   8
#define SHN_MMAP_CTRL_GRANULE_MASK     0x00007000u
#define SHN_MMAP_CTRL_GRANULE_SHIFT    12

/* Partition table window */
#define SHN_PART_SEL              0x0200u
#define SHN_PART_SEL_MASK         0x0000003Fu
#define SHN_PART_WAY_MASK         0x0204u
#define SHN_PART_WAY_MASK_MASK    0x0000FFFFu
#define SHN_PART_CAP_LIMIT        0x0208u
#define SHN_PART_BW_LIMIT         0x020Cu
#define SHN_PART_OCCUPANCY        0x0210u

/* Error records, one block a kind */
#define SHN_ERR_KINDS             6
#define SHN_ERR_ECC_CE            0
#define SHN_ERR_ECC_UE            1
#define SHN_ERR_PROTOCOL          2
#define SHN_ERR_UNMAPPED          3
#define SHN_ERR_MEM               4
#define SHN_ERR_LINK              5
#define SHN_ERR(k)                (0x0300u + 0x20u * (k))
#define SHN_ERR_STATUS(k)         (SHN_ERR(k) + 0x00u)
#define SHN_ERR_COUNT(k)          (SHN_ERR(k) + 0x04u)
#define SHN_ERR_ADDR_LO(k)        (SHN_ERR(k) + 0x08u)
#define SHN_ERR_ADDR_HI(k)        (SHN_ERR(k) + 0x0Cu)
#define SHN_ERR_INFO(k)           (SHN_ERR(k) + 0x10u)
#define SHN_ERR_STATUS_VALID      0x00000001u
#define SHN_ERR_STATUS_OVERFLOW   0x00000002u
#define SHN_ERR_COUNT_MASK        0x0000FFFFu
#define SHN_ERR_ADDR_HI_MASK      0x0000FFFFu
#define SHN_ERR_INFO_MASK         0x000000FFu

/* Protocol error codes in SHN_ERR_INFO bits [3:0] */
#define SHN_PERR_OPCODE           0x01u
#define SHN_PERR_UNEXPECTED       0x02u
#define SHN_PERR_IDLE_TRACKER     0x03u
#define SHN_PERR_IO_SOURCE        0x04u
#define SHN_PERR_LINK_OVERFLOW    0x05u
#define SHN_PERR_ATOMIC           0x06u

/* Memory error cases in SHN_ERR_INFO bits [7:6]; bits [5:0] hold an index */
#define SHN_MERR_CASE_MASK        0xC0u
#define SHN_MERR_CASE_SHIFT       6
#define SHN_MERR_INDEX_MASK       0x3Fu
#define SHN_MERR_READ_DATA        0u
#define SHN_MERR_WRITE_COMP       1u
#define SHN_MERR_UNEXPECTED_RSP   2u
#define SHN_MERR_UNEXPECTED_DAT   3u

/* Link-drop records: channels and outstanding work in SHN_ERR_INFO, memory nodes in SHN_ERR_ADDR_LO */
#define SHN_LERR_CHANNEL_MASK     0x1Fu
#define SHN_LERR_RSP_OUT          0x01u
#define SHN_LERR_SNP_OUT          0x02u
#define SHN_LERR_DAT_OUT          0x04u
#define SHN_LERR_MEM_REQ          0x08u
#define SHN_LERR_MEM_DAT_OUT      0x10u
#define SHN_LERR_READ             0x20u
#define SHN_LERR_WRITE            0x40u
#define SHN_LERR_TRACKER          0x80u
#define SHN_LERR_NODE_MASK        0x000000FFu

/* Interrupts */
#define SHN_IRQ_STATUS            0x0400u
#define SHN_IRQ_ENABLE            0x0404u
#define SHN_IRQ_ERR(k)            (1u << (k))
#define SHN_IRQ_ERR_MASK          0x0000003Fu
#define SHN_IRQ_EVT_OVF(c)        (1u << (8 + (c)))
#define SHN_IRQ_EVT_OVF_MASK      0x0000FF00u
#define SHN_IRQ_ENABLE_RESET      0x0000003Eu

/* Event counters */
#define SHN_EVT_COUNTERS          8
#define SHN_EVT_SEL(c)            (0x0500u + 0x08u * (c))
#define SHN_EVT_CNT(c)            (0x0504u + 0x08u * (c))
#define SHN_EVT_SEL_MASK          0x0000003Fu

/* Event select codes */
#define SHN_EVT_NONE              0u
#define SHN_EVT_SLC_HIT           1u
#define SHN_EVT_SLC_MISS          2u
#define SHN_EVT_SLC_READ_HIT      3u
#define SHN_EVT_SLC_READ_MISS     4u
#define SHN_EVT_SLC_FILL          5u
#define SHN_EVT_SLC_EVICT         6u
#define SHN_EVT_SF_ALLOC          7u
#define SHN_EVT_SF_BACK_INV       8u
#define SHN_EVT_SNP_SENT          9u
#define SHN_EVT_RETRY             10u
#define SHN_EVT_PCRD_GRANT        11u
#define SHN_EVT_MEM_READ          12u
#define SHN_EVT_MEM_WRITE         13u
#define SHN_EVT_ECC_CE            14u
#define SHN_EVT_ECC_UE            15u
#define SHN_EVT_TRK_ALLOC         16u
#define SHN_EVT_TRK_OCCUPANCY     17u
#define SHN_EVT_PIPE_PASS         18u
#define SHN_EVT_PIPE_REPLAY       19u
#define SHN_EVT_SET_STALL         20u
#define SHN_EVT_DMT               21u
#define SHN_EVT_DCT               22u
#define SHN_EVT_CYCLES            23u
#define SHN_EVT_PIPE_COMPLETE     24u

#endif
