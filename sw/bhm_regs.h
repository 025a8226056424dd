#ifndef BHM_REGS_H
#define BHM_REGS_H

/* identification */
#define BHM_ID                      0x000u
#define BHM_ID_VALUE                0x0042484Du
#define BHM_VERSION                 0x004u
#define BHM_VERSION_MAJOR_SHIFT     16u
#define BHM_VERSION_MAJOR_MASK      0xFFFF0000u
#define BHM_VERSION_MINOR_SHIFT     0u
#define BHM_VERSION_MINOR_MASK      0x0000FFFFu
#define BHM_HWCFG                   0x008u
#define BHM_HWCFG_PORTS_SHIFT       0u
#define BHM_HWCFG_PORTS_MASK        0x000000FFu
#define BHM_HWCFG_SLICES_SHIFT      8u
#define BHM_HWCFG_SLICES_MASK       0x0000FF00u
#define BHM_HWCFG_WINS_SHIFT        16u
#define BHM_HWCFG_WINS_MASK         0x00FF0000u
#define BHM_HWCFG_ERRQ_SHIFT        24u
#define BHM_HWCFG_ERRQ_MASK         0xFF000000u

/* global control and status */
#define BHM_CTRL                    0x010u
#define BHM_CTRL_SPEC_EN            0x00000001u
#define BHM_CTRL_POISON_FATAL       0x00000002u
#define BHM_CTRL_DRAIN_REQ          0x00000004u
#define BHM_CTRL_RESET              0x00000001u
#define BHM_STATUS                  0x014u
#define BHM_STATUS_DRAINED          0x00000001u
#define BHM_STATUS_PORT_IDLE_SHIFT  8u
#define BHM_STATUS_PORT_IDLE_MASK   0x00000F00u
#define BHM_STATUS_SLICE_IDLE_SHIFT 12u
#define BHM_STATUS_SLICE_IDLE_MASK  0x0000F000u

/* snoop timeout in cycles */
#define BHM_TIMEOUT                 0x018u
#define BHM_TIMEOUT_CYCLES_SHIFT    0u
#define BHM_TIMEOUT_CYCLES_MASK     0x000003FFu
#define BHM_TIMEOUT_MIN             64u
#define BHM_TIMEOUT_MAX             512u
#define BHM_TIMEOUT_RESET           512u

/* ordering mode, two bits per port */
#define BHM_ORD_MODE                0x01Cu
#define BHM_ORD_MODE_SHIFT(p)       (2u * (p))
#define BHM_ORD_MODE_MASK(p)        (0x3u << (2u * (p)))
#define BHM_ORD_STRICT              0u
#define BHM_ORD_RO                  1u
#define BHM_ORD_RO_IDO              2u

/* counter control */
#define BHM_CNT_CTRL                0x020u
#define BHM_CNT_CTRL_CLEAR          0x00000001u

/* error record layout, shared by the first error and the queue head */
#define BHM_ERR_CODE_SHIFT          0u
#define BHM_ERR_CODE_MASK           0x0000000Fu
#define BHM_ERR_FATAL               0x00000010u
#define BHM_ERR_SRC_SLICE           0x00000020u
#define BHM_ERR_UNIT_SHIFT          6u
#define BHM_ERR_UNIT_MASK           0x000000C0u
#define BHM_ERR_ID_SHIFT            8u
#define BHM_ERR_ID_MASK             0x0000FF00u
#define BHM_ERR_VALID               0x80000000u
#define BHM_ERR_ADDR_HI_MASK        0x0000FFFFu

/* error codes */
#define BHM_ERR_CROSS_4K            1u
#define BHM_ERR_FIXED_EXCL          2u
#define BHM_ERR_WLAST               3u
#define BHM_ERR_DECODE              4u
#define BHM_ERR_WPOISON             5u
#define BHM_ERR_CLEAN_INV           6u
#define BHM_ERR_TIMEOUT             7u
#define BHM_ERR_STRAY               8u
#define BHM_ERR_MEM_SLVERR          9u
#define BHM_ERR_MEM_DECERR          10u
#define BHM_ERR_RPOISON             11u
#define BHM_ERR_REFRESH             12u
#define BHM_ERR_ILLEGAL             13u

/* first error */
#define BHM_ERR_FIRST_INFO          0x040u
#define BHM_ERR_FIRST_ADDR_LO       0x044u
#define BHM_ERR_FIRST_ADDR_HI       0x048u

/* record queue */
#define BHM_ERR_LOG_INFO            0x050u
#define BHM_ERR_LOG_ADDR_LO         0x054u
#define BHM_ERR_LOG_ADDR_HI         0x058u
#define BHM_ERR_LOG_POP             0x05Cu
#define BHM_ERR_LOG_POP_POP         0x00000001u
#define BHM_ERR_LOG_OVERFLOW        0x060u
#define BHM_ERR_LOG_OVERFLOW_MASK   0x0000FFFFu
#define BHM_ERR_LOG_DEPTH           32u

/* interrupts */
#define BHM_IRQ_STATUS              0x070u
#define BHM_IRQ_ENABLE              0x074u
#define BHM_IRQ_NONFATAL            0x00000001u
#define BHM_IRQ_FATAL               0x00000002u

/* address windows, n = 0 to 15, page numbers are address bits 47:12 */
#define BHM_NUM_WINDOWS             16u
#define BHM_WIN_BASE_LO(n)          (0x100u + 0x20u * (n))
#define BHM_WIN_BASE_HI(n)          (0x104u + 0x20u * (n))
#define BHM_WIN_LIMIT_LO(n)         (0x108u + 0x20u * (n))
#define BHM_WIN_LIMIT_HI(n)         (0x10Cu + 0x20u * (n))
#define BHM_WIN_CTRL(n)             (0x110u + 0x20u * (n))
#define BHM_WIN_PAGE_SHIFT          12u
#define BHM_WIN_PAGE_HI_MASK        0x0000000Fu
#define BHM_WIN_CTRL_ENABLE         0x00000001u
#define BHM_WIN_CTRL_TYPE_SHIFT     1u
#define BHM_WIN_CTRL_TYPE_MASK      0x00000006u
#define BHM_WIN_CTRL_NS             0x00000008u
#define BHM_WIN_COHERENT            0u
#define BHM_WIN_NONSNOOP            1u
#define BHM_WIN_BLOCKED             2u

/* 48-bit counters, read LO then HI of the same counter */
#define BHM_CNT_LO(k)               (0x400u + 8u * (k))
#define BHM_CNT_HI(k)               (0x404u + 8u * (k))
#define BHM_CNT_HI_MASK             0x0000FFFFu
#define BHM_CNT_P_RD_LINES(p)       (4u * (p))
#define BHM_CNT_P_WR_LINES(p)       (4u * (p) + 1u)
#define BHM_CNT_P_RD_BURSTS(p)      (4u * (p) + 2u)
#define BHM_CNT_P_WR_BURSTS(p)      (4u * (p) + 3u)
#define BHM_CNT_SNP_SR              16u
#define BHM_CNT_SNP_SRI             17u
#define BHM_CNT_SNP_SI              18u
#define BHM_CNT_RSP_MISS            19u
#define BHM_CNT_RSP_CLEAN           20u
#define BHM_CNT_RSP_MOD             21u
#define BHM_CNT_INSNP               22u
#define BHM_CNT_RELEASE             23u
#define BHM_CNT_STALL               24u
#define BHM_CNT_REFETCH             25u
#define BHM_CNT_REPLAY              26u
#define BHM_CNT_TIMEOUT             27u
#define BHM_CNT_ERR_CODE(c)         (32u + (c))

#endif
