/* Pyay-L2 register map: byte offsets on the APB port, field masks and shifts.
 * Same map as pyl2_pkg and the interface specification, registers section. */

#ifndef PYL2_REGS_H
#define PYL2_REGS_H

/* Offsets */
#define PYL2_ID                 0x000u /* RO */
#define PYL2_VERSION            0x004u /* RO */
#define PYL2_CONFIG0            0x008u /* RO */
#define PYL2_CONFIG1            0x00Cu /* RO */
#define PYL2_CTRL               0x010u /* RW */
#define PYL2_PF_THRESHOLD       0x014u /* RW */
#define PYL2_SCRUB_INTERVAL     0x018u /* RW */
#define PYL2_IRQ_STATUS         0x020u /* W1C */
#define PYL2_IRQ_ENABLE         0x024u /* RW */
#define PYL2_CMO_CMD            0x040u /* RW, a write starts the command */
#define PYL2_CMO_ADDR_LO        0x044u /* RW */
#define PYL2_CMO_ADDR_HI        0x048u /* RW */
#define PYL2_CMO_SETWAY         0x04Cu /* RW */
#define PYL2_CMO_STATUS         0x050u /* BUSY RO, DONE and ERROR W1C */
#define PYL2_ERR_CE_INFO        0x080u /* VALID W1C, rest RO */
#define PYL2_ERR_CE_SET         0x084u /* RO */
#define PYL2_ERR_CE_ADDR_LO     0x088u /* RO */
#define PYL2_ERR_CE_ADDR_HI     0x08Cu /* RO */
#define PYL2_ERR_CE_COUNT       0x090u /* any write clears */
#define PYL2_ERR_UE_INFO        0x0A0u /* VALID W1C, rest RO */
#define PYL2_ERR_UE_SET         0x0A4u /* RO */
#define PYL2_ERR_UE_ADDR_LO     0x0A8u /* RO */
#define PYL2_ERR_UE_ADDR_HI     0x0ACu /* RO */
#define PYL2_ERR_UE_COUNT       0x0B0u /* any write clears */
#define PYL2_ERR_INJECT         0x0C0u /* RW, ARM clears itself */
#define PYL2_PART_MASK_BASE     0x100u /* RW, one per client */
#define PYL2_PART_MASK(client)  (PYL2_PART_MASK_BASE + 4u * (unsigned)(client))
#define PYL2_COUNTER_BASE       0x200u /* any write clears */
#define PYL2_COUNTER(index)     (PYL2_COUNTER_BASE + 4u * (unsigned)(index))

/* Values */
#define PYL2_ID_VALUE           0x50594C32u /* "PYL2" */
#define PYL2_VERSION_VALUE      0x00010000u

/* Field helpers: mask in place and shift */
#define PYL2_FIELD_GET(reg, name) (((reg) & name##_MASK) >> name##_SHIFT)
#define PYL2_FIELD_SET(name, value) (((unsigned)(value) << name##_SHIFT) & name##_MASK)

/* VERSION */
#define PYL2_VERSION_MINOR_SHIFT 0
#define PYL2_VERSION_MINOR_MASK  0x0000FFFFu
#define PYL2_VERSION_MAJOR_SHIFT 16
#define PYL2_VERSION_MAJOR_MASK  0xFFFF0000u

/* CONFIG0 */
#define PYL2_CONFIG0_CLIENTS_SHIFT   0
#define PYL2_CONFIG0_CLIENTS_MASK    0x000000FFu
#define PYL2_CONFIG0_BANKS_SHIFT     8
#define PYL2_CONFIG0_BANKS_MASK      0x0000FF00u
#define PYL2_CONFIG0_WAYS_SHIFT      16
#define PYL2_CONFIG0_WAYS_MASK       0x00FF0000u
#define PYL2_CONFIG0_ADDR_BITS_SHIFT 24
#define PYL2_CONFIG0_ADDR_BITS_MASK  0xFF000000u

/* CONFIG1 */
#define PYL2_CONFIG1_KIB_SHIFT        0
#define PYL2_CONFIG1_KIB_MASK         0x0000FFFFu
#define PYL2_CONFIG1_MSHRS_SHIFT      16
#define PYL2_CONFIG1_MSHRS_MASK       0x00FF0000u
#define PYL2_CONFIG1_BEAT_BYTES_SHIFT 24 /* DATA_BITS / 8 */
#define PYL2_CONFIG1_BEAT_BYTES_MASK  0xFF000000u

/* CTRL */
#define PYL2_CTRL_PF_EN_SHIFT    0
#define PYL2_CTRL_PF_EN_MASK     0x00000001u
#define PYL2_CTRL_SCRUB_EN_SHIFT 1
#define PYL2_CTRL_SCRUB_EN_MASK  0x00000002u

/* PF_THRESHOLD, SCRUB_INTERVAL */
#define PYL2_PF_THRESHOLD_SHIFT   0
#define PYL2_PF_THRESHOLD_MASK    0x0000003Fu
#define PYL2_PF_THRESHOLD_RESET   4u
#define PYL2_SCRUB_INTERVAL_SHIFT 0
#define PYL2_SCRUB_INTERVAL_MASK  0x0000FFFFu
#define PYL2_SCRUB_INTERVAL_RESET 0x1000u

/* IRQ_STATUS and IRQ_ENABLE */
#define PYL2_IRQ_CE       0x00000001u /* correctable error logged */
#define PYL2_IRQ_UE       0x00000002u /* uncorrectable data, poison, parity or memory error */
#define PYL2_IRQ_PROTOCOL 0x00000004u /* client or DMA protocol error */
#define PYL2_IRQ_CMO_DONE 0x00000008u /* maintenance command finished without error */
#define PYL2_IRQ_CMO_ERR  0x00000010u /* maintenance command finished with an error */
#define PYL2_IRQ_ALL      0x0000001Fu

/* CMO_CMD */
#define PYL2_CMO_CMD_OP_SHIFT    0
#define PYL2_CMO_CMD_OP_MASK     0x00000003u
#define PYL2_CMO_OP_CLEAN        0u
#define PYL2_CMO_OP_INVALIDATE   1u /* discards dirty data */
#define PYL2_CMO_OP_FLUSH        2u
#define PYL2_CMO_CMD_SCOPE_SHIFT 2
#define PYL2_CMO_CMD_SCOPE_MASK  0x0000000Cu
#define PYL2_CMO_SCOPE_ADDRESS   0u
#define PYL2_CMO_SCOPE_SETWAY    1u
#define PYL2_CMO_SCOPE_ALL       2u

/* CMO_ADDR_LO: byte address [31:6]; CMO_ADDR_HI: byte address [ADDR_BITS-1:32] */
#define PYL2_CMO_ADDR_LO_MASK 0xFFFFFFC0u

/* CMO_SETWAY */
#define PYL2_CMO_SETWAY_SET_SHIFT  0
#define PYL2_CMO_SETWAY_SET_MASK   0x00007FFFu
#define PYL2_CMO_SETWAY_WAY_SHIFT  16
#define PYL2_CMO_SETWAY_WAY_MASK   0x000F0000u
#define PYL2_CMO_SETWAY_BANK_SHIFT 24
#define PYL2_CMO_SETWAY_BANK_MASK  0x07000000u

/* CMO_STATUS */
#define PYL2_CMO_STATUS_BUSY  0x00000001u /* RO */
#define PYL2_CMO_STATUS_DONE  0x00000002u /* W1C */
#define PYL2_CMO_STATUS_ERROR 0x00000004u /* W1C */

/* ERR_CE_INFO and ERR_UE_INFO */
#define PYL2_ERR_INFO_KIND_SHIFT   0
#define PYL2_ERR_INFO_KIND_MASK    0x0000000Fu
#define PYL2_ERR_INFO_CLIENT_SHIFT 4
#define PYL2_ERR_INFO_CLIENT_MASK  0x000000F0u
#define PYL2_ERR_INFO_BANK_SHIFT   8
#define PYL2_ERR_INFO_BANK_MASK    0x00000700u
#define PYL2_ERR_INFO_SOURCE_SHIFT 12
#define PYL2_ERR_INFO_SOURCE_MASK  0x00003000u
#define PYL2_ERR_INFO_WAY_SHIFT    16
#define PYL2_ERR_INFO_WAY_MASK     0x000F0000u
#define PYL2_ERR_INFO_MORE         0x40000000u /* further errors after the logged one */
#define PYL2_ERR_INFO_VALID        0x80000000u /* W1C: clears INFO, SET and ADDR; not COUNT */

/* ERR_*_INFO.SOURCE */
#define PYL2_ERR_SOURCE_BANK   0u
#define PYL2_ERR_SOURCE_FABRIC 1u
#define PYL2_ERR_SOURCE_MEMORY 2u
#define PYL2_ERR_SOURCE_DMA    3u

/* ERR_*_INFO.KIND (err_kind_e) */
#define PYL2_ERR_DATA_CE    1u /* single-bit data error, corrected */
#define PYL2_ERR_DATA_UE    2u /* double-bit or poisoned data sent corrupt */
#define PYL2_ERR_TAG_PARITY 3u
#define PYL2_ERR_MEM_READ   4u /* RRESP error on a fill or DMA read */
#define PYL2_ERR_MEM_WRITE  5u /* BRESP error: written data lost */
#define PYL2_ERR_PROTOCOL   6u /* a client or the DMA port broke the protocol */
#define PYL2_ERR_POISON_IN  7u /* RUSER or C corrupt stored as poison */

/* ERR_*_SET */
#define PYL2_ERR_SET_MASK 0x00007FFFu

/* ERR_INJECT: the next data-array beat written in BANK gets data bit 0 (DOUBLE: bits 0
 * and 1) of its 64-bit word 0 flipped; ARM reads 1 until that write */
#define PYL2_ERR_INJECT_ARM        0x00000001u
#define PYL2_ERR_INJECT_DOUBLE     0x00000002u
#define PYL2_ERR_INJECT_BANK_SHIFT 8
#define PYL2_ERR_INJECT_BANK_MASK  0x00000700u
#define PYL2_ERR_INJECT_TAG        0x00000004u /* flip WAY's tag parity in the next row write */
#define PYL2_ERR_INJECT_WAY_SHIFT  16
#define PYL2_ERR_INJECT_WAY_MASK   0x000F0000u

/* PART_MASK: bit w allows way w; bits >= WAYS read 0 */
#define PYL2_PART_MASK_MASK 0x0000FFFFu

/* COUNTER indices */
#define PYL2_COUNTER_HITS       0u
#define PYL2_COUNTER_MISSES     1u
#define PYL2_COUNTER_WRITEBACKS 2u
#define PYL2_COUNTER_PROBES     3u
#define PYL2_COUNTER_PF_ISSUED  4u
#define PYL2_COUNTER_PF_USEFUL  5u
#define PYL2_COUNTER_DMA_READS  6u
#define PYL2_COUNTER_DMA_WRITES 7u
#define PYL2_COUNTERS           8u

#endif /* PYL2_REGS_H */
