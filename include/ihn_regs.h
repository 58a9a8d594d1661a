#ifndef IHN_REGS_H
#define IHN_REGS_H

#include <stdint.h>

/* Byte offsets from the APB base of the block. Every register is 32 bits
 * wide and must be accessed as a whole word. */

/* GLOBAL REGISTERS */
#define IHN_ID                    0x0000u
#define IHN_BUILD0                0x0004u
#define IHN_BUILD1                0x0008u
#define IHN_STATUS                0x000Cu
#define IHN_IRQ_STATUS            0x0010u
#define IHN_IRQ_ENABLE            0x0014u
#define IHN_CNT_CTRL              0x0018u
#define IHN_QOS_RESERVE           0x0020u
#define IHN_QOS_AGING             0x0024u
#define IHN_DBG_CTRL              0x0040u
#define IHN_DBG_ENTRY             0x0044u
#define IHN_DBG_ENTRY_CHECK       0x0048u
#define IHN_DBG_SETSTATE          0x004Cu
#define IHN_LOST_CLEAR            0x0050u

/* PER-PORT BLOCKS (caching ports first, then I/O ports) */
#define IHN_PORT_BASE(p)          (0x1000u + 0x100u * (uint32_t)(p))
#define IHN_PORT_STATUS(p)        (IHN_PORT_BASE(p) + 0x00u)
#define IHN_PORT_INFO(p)          (IHN_PORT_BASE(p) + 0x04u)
#define IHN_POLICY(p)             (IHN_PORT_BASE(p) + 0x10u)
#define IHN_GRANT_MAP(p)          (IHN_PORT_BASE(p) + 0x14u)
#define IHN_SNOOP_MAP(p)          (IHN_PORT_BASE(p) + 0x18u)
#define IHN_REQ_MAP(p, n)         (IHN_PORT_BASE(p) + 0x20u + 4u * (uint32_t)(n))
#define IHN_PERR_INFO(p)          (IHN_PORT_BASE(p) + 0x40u)
#define IHN_PERR_MSG(p)           (IHN_PORT_BASE(p) + 0x44u)
#define IHN_PERR_COUNT(p)         (IHN_PORT_BASE(p) + 0x48u)
#define IHN_EXERR_INFO(p)         (IHN_PORT_BASE(p) + 0x50u)
#define IHN_EXERR_ADDR_LO(p)      (IHN_PORT_BASE(p) + 0x54u)
#define IHN_EXERR_ADDR_HI(p)      (IHN_PORT_BASE(p) + 0x58u)
#define IHN_PORT_CNT_REQ(p)       (IHN_PORT_BASE(p) + 0x80u)
#define IHN_PORT_CNT_RETRY(p)     (IHN_PORT_BASE(p) + 0x84u)

/* PER-SLICE BLOCKS */
#define IHN_SLICE_BASE(s)         (0x2000u + 0x100u * (uint32_t)(s))
#define IHN_SLICE_STATUS(s)       (IHN_SLICE_BASE(s) + 0x00u)
#define IHN_CE_COUNT(s)           (IHN_SLICE_BASE(s) + 0x10u)
#define IHN_UE_INFO(s)            (IHN_SLICE_BASE(s) + 0x14u)
#define IHN_MERR_INFO(s)          (IHN_SLICE_BASE(s) + 0x20u)
#define IHN_MERR_ADDR_LO(s)       (IHN_SLICE_BASE(s) + 0x24u)
#define IHN_MERR_ADDR_HI(s)       (IHN_SLICE_BASE(s) + 0x28u)
#define IHN_SLICE_CNT_LOOKUP(s)   (IHN_SLICE_BASE(s) + 0x40u)
#define IHN_SLICE_CNT_HIT(s)      (IHN_SLICE_BASE(s) + 0x44u)
#define IHN_SLICE_CNT_SNOOP(s)    (IHN_SLICE_BASE(s) + 0x48u)
#define IHN_SLICE_CNT_RETRY(s)    (IHN_SLICE_BASE(s) + 0x4Cu)
#define IHN_SLICE_CNT_MEM_READ(s) (IHN_SLICE_BASE(s) + 0x50u)
#define IHN_SLICE_CNT_MEM_WRITE(s) (IHN_SLICE_BASE(s) + 0x54u)

/* FIELD ACCESS */
#define IHN_FIELD_GET(reg, name)  (((reg) >> name##_SHIFT) & name##_MASK)
#define IHN_FIELD_SET(name, val)  (((uint32_t)(val) & name##_MASK) << name##_SHIFT)

/* ID */
#define IHN_ID_VALUE              0x49480100u
#define IHN_ID_PART_SHIFT         16
#define IHN_ID_PART_MASK          0xFFFFu
#define IHN_ID_MAJOR_SHIFT        8
#define IHN_ID_MAJOR_MASK         0xFFu
#define IHN_ID_MINOR_SHIFT        0
#define IHN_ID_MINOR_MASK         0xFFu

/* BUILD0 and BUILD1 */
#define IHN_BUILD0_CPORTS_SHIFT   0
#define IHN_BUILD0_CPORTS_MASK    0xFu
#define IHN_BUILD0_IOPORTS_SHIFT  4
#define IHN_BUILD0_IOPORTS_MASK   0xFu
#define IHN_BUILD0_SLICES_SHIFT   8
#define IHN_BUILD0_SLICES_MASK    0xFu
#define IHN_BUILD0_TRACKERS_SHIFT 16
#define IHN_BUILD0_TRACKERS_MASK  0xFFu
#define IHN_BUILD0_WAYS_SHIFT     24
#define IHN_BUILD0_WAYS_MASK      0xFFu
#define IHN_BUILD1_SETS_SHIFT     0
#define IHN_BUILD1_SETS_MASK      0xFFFFu
#define IHN_BUILD1_TAG_BITS_SHIFT 16
#define IHN_BUILD1_TAG_BITS_MASK  0xFFu

/* STATUS */
#define IHN_STATUS_INIT_DONE      (1u << 0)

/* IRQ_STATUS and IRQ_ENABLE */
#define IHN_IRQ_CE                (1u << 0)
#define IHN_IRQ_UE                (1u << 1)
#define IHN_IRQ_PERR              (1u << 2)
#define IHN_IRQ_MERR              (1u << 3)
#define IHN_IRQ_EXERR             (1u << 4)
#define IHN_IRQ_LINK              (1u << 5)
#define IHN_IRQ_COH               (1u << 6)

/* CNT_CTRL */
#define IHN_CNT_CTRL_ENABLE       (1u << 0)
#define IHN_CNT_CTRL_CLEAR        (1u << 1)

/* QOS_RESERVE: trackers per slice held back from the classes below, class 3 highest */
#define IHN_QOS_RESERVE_SHIFT(c)  (8 * (c))
#define IHN_QOS_RESERVE_MASK      0x7Fu

/* QOS_AGING */
#define IHN_QOS_AGING_LIMIT_SHIFT 0
#define IHN_QOS_AGING_LIMIT_MASK  0xFFu

/* DBG_CTRL and LOST_CLEAR */
#define IHN_DBG_SET_SHIFT         0
#define IHN_DBG_SET_MASK          0x3FFu
#define IHN_DBG_WAY_SHIFT         16
#define IHN_DBG_WAY_MASK          0xFu
#define IHN_DBG_SLICE_SHIFT       24
#define IHN_DBG_SLICE_MASK        0x3u
#define IHN_DBG_BUSY              (1u << 31)

/* DBG_ENTRY_CHECK and DBG_SETSTATE */
#define IHN_DBG_ENTRY_CHECK_MASK  0x7Fu
#define IHN_DBG_SETSTATE_PLRU_SHIFT 0
#define IHN_DBG_SETSTATE_PLRU_MASK 0x7FFFu
#define IHN_DBG_SETSTATE_LOST     (1u << 15)
#define IHN_DBG_SETSTATE_CHECK_SHIFT 16
#define IHN_DBG_SETSTATE_CHECK_MASK 0x3Fu

/* Filter entry in DBG_ENTRY: presence in the low bits, then state, then tag */
#define IHN_ENTRY_PRESENCE(w, cports)  ((w) & ((1u << (cports)) - 1u))
#define IHN_ENTRY_STATE(w, cports)     (((w) >> (cports)) & 0x3u)
#define IHN_ENTRY_TAG(w, cports, tag_bits) \
  (((w) >> ((cports) + 2)) & ((1u << (tag_bits)) - 1u))

/* PORT_STATUS */
#define IHN_PORT_LINK_UP          (1u << 0)
#define IHN_PORT_IN_DOMAIN        (1u << 1)
#define IHN_PORT_LINK_REQ         (1u << 2)
#define IHN_PORT_LINK_ACK         (1u << 3)
#define IHN_PORT_COH_REQ          (1u << 4)
#define IHN_PORT_COH_ACK          (1u << 5)
#define IHN_PORT_COH_STATE_SHIFT  8
#define IHN_PORT_COH_STATE_MASK   0x7u
#define IHN_COH_STATE_DOWN        0u
#define IHN_COH_STATE_OUT         1u
#define IHN_COH_STATE_ENTERING    2u
#define IHN_COH_STATE_IN          3u
#define IHN_COH_STATE_EXITING     4u

/* PORT_INFO */
#define IHN_PORT_KIND_SHIFT       0
#define IHN_PORT_KIND_MASK        0x3u
#define IHN_PORT_KIND_MESI        1u
#define IHN_PORT_KIND_MEI         2u
#define IHN_PORT_KIND_IO          3u

/* POLICY */
#define IHN_POLICY_CAN_HOLD_S     (1u << 0)
#define IHN_POLICY_READ_NONALLOC  (1u << 1)
#define IHN_POLICY_SILENT_EVICT   (1u << 2)
#define IHN_POLICY_UNSHARED_UC    (1u << 3)

/* GRANT_MAP: one nibble per canonical state, bit 2 holdable, bits 1:0 native state */
#define IHN_GRANT_SHIFT(st)       (4 * (st))
#define IHN_GRANT_HOLDABLE        0x4u
#define IHN_GRANT_STATE_MASK      0x3u

/* SNOOP_MAP: one nibble per canonical snoop, bits 1:0 native snoop */
#define IHN_SNOOP_SHIFT(snp)      (4 * (snp))
#define IHN_SNOOP_MASK            0x3u

/* REQ_MAP: native opcode n sits in byte n % 4 of REQ_MAP(n / 4) */
#define IHN_REQ_SHIFT(n)          (8 * ((n) % 4))
#define IHN_REQ_VALID             0x10u
#define IHN_REQ_OP_MASK           0xFu

/* PERR_INFO and PERR_MSG */
#define IHN_PERR_VALID            (1u << 0)
#define IHN_PERR_KIND_SHIFT       4
#define IHN_PERR_KIND_MASK        0xFu
#define IHN_PERR_TAG_SHIFT        0
#define IHN_PERR_TAG_MASK         0xFFu
#define IHN_PERR_OPCODE_SHIFT     8
#define IHN_PERR_OPCODE_MASK      0xFu
#define IHN_PERR_CHANNEL_SHIFT    12
#define IHN_PERR_CHANNEL_MASK     0x7u

#define IHN_PERR_OPCODE           1u  /* unmapped native opcode */
#define IHN_PERR_DOMAIN           2u  /* caching request from outside the domain */
#define IHN_PERR_TAG              3u  /* response or data that no tracker expects */
#define IHN_PERR_CREDIT           4u  /* message sent without a credit */
#define IHN_PERR_GRANT            5u  /* grant of a state the table marks not holdable */
#define IHN_PERR_ATOMIC           6u  /* atomic with a bad size, alignment or operation */
#define IHN_PERR_RESEND           7u  /* granted flag without a credit grant */
#define IHN_PERR_SNOOP_RSP        8u  /* snoop response flags that do not fit the snoop */
#define IHN_PERR_LINK             9u  /* link acknowledge dropped with work outstanding */
#define IHN_PERR_COH              10u /* coherence handshake out of sequence */
#define IHN_PERR_AXI              11u /* AXI burst that breaks the AXI rules */
#define IHN_PERR_HELD             12u /* write, atomic or invalidation from a holder of the line */

#define IHN_CHANNEL_REQ           0u
#define IHN_CHANNEL_RSP           1u
#define IHN_CHANNEL_DAT           2u
#define IHN_CHANNEL_LINK          3u
#define IHN_CHANNEL_COH           4u
#define IHN_CHANNEL_AXI_READ      5u
#define IHN_CHANNEL_AXI_WRITE     6u

/* EXERR_INFO, UE_INFO and MERR_INFO */
#define IHN_RECORD_VALID          (1u << 0)
#define IHN_RECORD_OVERFLOW       (1u << 1)
#define IHN_EXERR_COUNT_SHIFT     16
#define IHN_EXERR_COUNT_MASK      0xFFFFu
#define IHN_UE_SET_STATE          (1u << 2)
#define IHN_UE_WAY_SHIFT          4
#define IHN_UE_WAY_MASK           0xFu
#define IHN_UE_SET_SHIFT          16
#define IHN_UE_SET_MASK           0x3FFu
#define IHN_MERR_WRITE            (1u << 2)  /* the first error was on B, else on R */
#define IHN_MERR_RESP_SHIFT       4
#define IHN_MERR_RESP_MASK        0x3u

/* EXERR_ADDR_LO, EXERR_ADDR_HI, MERR_ADDR_LO and MERR_ADDR_HI: line address bits */
#define IHN_ADDR_LO_MASK          0xFFFFFFC0u
#define IHN_ADDR_HI_MASK          0xFFu

/* PERR_MSG.TAG of a TAG error: the home tag, slice above the tracker */
#define IHN_HTAG_SLICE_SHIFT      6
#define IHN_HTAG_SLICE_MASK       0x3u
#define IHN_HTAG_TRACKER_SHIFT    0
#define IHN_HTAG_TRACKER_MASK     0x3Fu

/* SLICE_STATUS */
#define IHN_SLICE_INIT_DONE       (1u << 0)
#define IHN_SLICE_BUSY_SHIFT      8
#define IHN_SLICE_BUSY_MASK       0xFFu

/* CANONICAL ENCODINGS FOR THE TABLES */
#define IHN_ST_I                  0u
#define IHN_ST_S                  1u
#define IHN_ST_UC                 2u
#define IHN_ST_UD                 3u

#define IHN_OP_READ_SHARED        0u
#define IHN_OP_READ_UNIQUE        1u
#define IHN_OP_READ_ONCE          2u
#define IHN_OP_CLEAN_UNIQUE       3u
#define IHN_OP_WRITE_BACK         4u
#define IHN_OP_EVICT              5u
#define IHN_OP_WRITE_FULL         6u
#define IHN_OP_WRITE_PARTIAL      7u
#define IHN_OP_ATOMIC             8u
#define IHN_OP_CLEAN_SHARED       9u
#define IHN_OP_CLEAN_INVALID      10u
#define IHN_OP_MAKE_INVALID       11u

#define IHN_SNP_SHARED            0u
#define IHN_SNP_CLEAN             1u
#define IHN_SNP_UNIQUE            2u
#define IHN_SNP_INVALID           3u

/* RESET TABLES */
#define IHN_MESI_POLICY           0x00000009u
#define IHN_MESI_GRANT_MAP        0x00007654u
#define IHN_MESI_SNOOP_MAP        0x00003210u
#define IHN_MESI_REQ_MAP0         0x13121110u
#define IHN_MESI_REQ_MAP1         0x17161514u
#define IHN_MESI_REQ_MAP2         0x1B1A1918u
#define IHN_MESI_REQ_MAP3         0x00000000u

#define IHN_MEI_POLICY            0x00000008u
#define IHN_MEI_NONALLOC_POLICY   0x0000000Au
#define IHN_MEI_GRANT_MAP         0x00006504u
#define IHN_MEI_SNOOP_MAP         0x00002010u
#define IHN_MEI_REQ_MAP0          0x14121110u
#define IHN_MEI_REQ_MAP1          0x18171615u
#define IHN_MEI_REQ_MAP2          0x001B1A19u
#define IHN_MEI_REQ_MAP3          0x00000000u

#endif
