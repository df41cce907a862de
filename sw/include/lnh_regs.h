#ifndef LNH_REGS_H
#define LNH_REGS_H

/* byte offsets, every register is 32 bits */
#define LNH_ID                 0x000u
#define LNH_BUILD              0x004u
#define LNH_HUB_CFG            0x010u
#define LNH_US_CYCLES          0x014u
#define LNH_TT_PERIODIC        0x018u
#define LNH_TYPE2_WAIT         0x01Cu
#define LNH_CUT_LINES          0x020u
#define LNH_IDLE_US            0x024u
#define LNH_ITP_UNIT           0x028u
#define LNH_PORT_RETRAIN       0x040u
#define LNH_PORT_STATE         0x044u
#define LNH_PORT_CHANGE        0x048u
#define LNH_LMP_STATE          0x04Cu
#define LNH_IRQ_STATUS         0x050u
#define LNH_IRQ_ENABLE         0x054u
#define LNH_UP_LINK            0x058u
#define LNH_MISROUTE           0x060u
#define LNH_ITP_DROP           0x064u
#define LNH_HS_DROP            0x06Cu
#define LNH_MBX_TX_HDR(n)      (0x300u + 4u * (n))
#define LNH_MBX_TX_INFO        0x30Cu
#define LNH_MBX_TX_DATA        0x310u
#define LNH_MBX_TX_CTRL        0x314u
#define LNH_MBX_TX_STATUS      0x318u
#define LNH_MBX_RX_HDR(n)      (0x320u + 4u * (n))
#define LNH_MBX_RX_INFO        0x32Cu
#define LNH_MBX_RX_DATA        0x330u
#define LNH_MBX_RX_CTRL        0x334u
#define LNH_LPM_CFG(p)         (0x400u + 4u * (p))
#define LNH_LMP_CAP_DW(n)      (0x500u + 4u * (n))
#define LNH_LMP_CFG_DW(n)      (0x510u + 4u * (n))
#define LNH_LMP_RSP_DW(n)      (0x520u + 4u * (n))
#define LNH_LMP_TX_DW(n)       (0x540u + 4u * (n))
#define LNH_LMP_TX_CTRL        0x54Cu
#define LNH_LMP_TX_STATUS      0x550u
#define LNH_LMP_RX_DW(n)       (0x560u + 4u * (n))
#define LNH_LMP_RX_INFO        0x56Cu
#define LNH_LMP_RX_CTRL        0x570u

#define LNH_ID_VALUE           0x4C4E4801u

/* per-port counters */
#define LNH_PORT_CNT_BASE      0x100u
#define LNH_PORT_CNT_STRIDE    0x040u
#define LNH_PORT_CNT(p, c)     (LNH_PORT_CNT_BASE + LNH_PORT_CNT_STRIDE * (p) + (c))
#define LNH_CNT_HDR_ERR        0x00u
#define LNH_CNT_SEQ_ERR        0x04u
#define LNH_CNT_LBAD_SENT      0x08u
#define LNH_CNT_REPLAY         0x0Cu
#define LNH_CNT_RECOVERY       0x10u
#define LNH_CNT_NO_CREDIT      0x14u
#define LNH_CNT_LCMD_DROP      0x18u
#define LNH_CNT_DPP_BAD        0x1Cu
#define LNH_CNT_TX_EDB         0x20u
#define LNH_CNT_ECC_CORR       0x24u
#define LNH_CNT_ECC_UNCORR     0x28u
#define LNH_CNT_ITP_MISS       0x2Cu
#define LNH_CNT_UNCFG_DROP     0x30u
#define LNH_CNT_LMP_DROP       0x34u
#define LNH_CNT_LPM_ENTRY      0x38u
#define LNH_CNT_LPM_REJECT     0x3Cu
#define LNH_CNT_MASK           0xFFFFu

/* BUILD */
#define LNH_BUILD_DS_PORTS_SHIFT    0u
#define LNH_BUILD_DS_PORTS_MASK     0x0000000Fu
#define LNH_BUILD_POOL_BANKS_SHIFT  4u
#define LNH_BUILD_POOL_BANKS_MASK   0x000000F0u
#define LNH_BUILD_SLOTS_SHIFT       8u
#define LNH_BUILD_SLOTS_MASK        0x0000FF00u

/* HUB_CFG */
#define LNH_HUB_CFG_HUB_DEPTH_SHIFT   0u
#define LNH_HUB_CFG_HUB_DEPTH_MASK    0x00000007u
#define LNH_HUB_CFG_DEPTH_VALID_SHIFT 3u
#define LNH_HUB_CFG_DEPTH_VALID_MASK  0x00000008u
#define LNH_HUB_CFG_HUB_ADDR_SHIFT    8u
#define LNH_HUB_CFG_HUB_ADDR_MASK     0x00007F00u

/* configuration fields */
#define LNH_US_CYCLES_MASK     0x000003FFu
#define LNH_TT_PERIODIC_MASK   0x000000FFu
#define LNH_TYPE2_WAIT_MASK    0x000000FFu
#define LNH_CUT_LINES_MASK     0x00000007u
#define LNH_IDLE_US_MASK       0x0000FFFFu
#define LNH_ITP_UNIT_MASK      0x00FFFFFFu
#define LNH_ITP_UNIT_ONE       0x00010000u

/* PORT_STATE, 4 bits per port */
#define LNH_PORT_STATE_SHIFT(p)     (4u * (p))
#define LNH_PORT_STATE_LINK_MASK    0x7u
#define LNH_PORT_STATE_GEN2_MASK    0x8u
#define LNH_LINK_DOWN          0u
#define LNH_LINK_POLLING       1u
#define LNH_LINK_U0            2u
#define LNH_LINK_U1            3u
#define LNH_LINK_U2            4u
#define LNH_LINK_U3            5u
#define LNH_LINK_RECOVERY      6u

/* UP_LINK, port 0 with its lane count */
#define LNH_UP_LINK_STATE_MASK      0x07u
#define LNH_UP_LINK_GEN2_MASK       0x08u
#define LNH_UP_LINK_X2_MASK         0x10u

/* PORT_CHANGE, bit p per port */
#define LNH_PORT_CHANGE_BIT(p)      (1u << (p))

/* LMP_STATE, 2 bits per port */
#define LNH_LMP_STATE_SHIFT(p)      (2u * (p))
#define LNH_LMP_STATE_MASK          0x3u
#define LNH_LMP_IDLE           0u
#define LNH_LMP_CAP            1u
#define LNH_LMP_CFG            2u
#define LNH_LMP_DONE           3u

/* IRQ_STATUS and IRQ_ENABLE */
#define LNH_IRQ_ECC_UNCORR     0x1u
#define LNH_IRQ_RECOVERY       0x2u
#define LNH_IRQ_MBX_RX         0x4u
#define LNH_IRQ_MBX_TX_DONE    0x8u
#define LNH_IRQ_LMP_RX         0x10u
#define LNH_IRQ_LINK_CHANGE    0x20u
#define LNH_IRQ_LMP_TX_DONE    0x40u

/* MBX_TX_INFO and MBX_RX_INFO */
#define LNH_MBX_INFO_LEN_SHIFT      0u
#define LNH_MBX_INFO_LEN_MASK       0x000007FFu
#define LNH_MBX_INFO_HAS_DPP_SHIFT  16u
#define LNH_MBX_INFO_HAS_DPP_MASK   0x00010000u
#define LNH_MBX_INFO_BAD_SHIFT      17u
#define LNH_MBX_INFO_BAD_MASK       0x00020000u
#define LNH_MBX_INFO_VALID_SHIFT    31u
#define LNH_MBX_INFO_VALID_MASK     0x80000000u

/* mailbox control and status */
#define LNH_MBX_TX_CTRL_SEND        0x1u
#define LNH_MBX_TX_STATUS_BUSY      0x1u
#define LNH_MBX_RX_CTRL_RELEASE     0x1u

/* LPM_CFG */
#define LNH_LPM_U1_TIMEOUT_SHIFT    0u
#define LNH_LPM_U1_TIMEOUT_MASK     0x000000FFu
#define LNH_LPM_U2_TIMEOUT_SHIFT    8u
#define LNH_LPM_U2_TIMEOUT_MASK     0x0000FF00u
#define LNH_LPM_FORCE_PM_ACCEPT     0x00010000u
#define LNH_LPM_U3_REQ              0x00020000u
#define LNH_LPM_RESUME              0x00040000u
#define LNH_LPM_U1_ENABLE           0x00080000u
#define LNH_LPM_U2_ENABLE           0x00100000u

/* LMP payload DW0 keeps bits 31:9, type and subtype are filled in by the port */
#define LNH_LMP_PAYLOAD_DW0_MASK    0xFFFFFE00u

/* LMP transmit and receive */
#define LNH_LMP_TX_CTRL_PORT_MASK   0x00000007u
#define LNH_LMP_TX_STATUS_BUSY      0x1u
#define LNH_LMP_RX_INFO_PORT_MASK   0x00000007u
#define LNH_LMP_RX_INFO_VALID_MASK  0x80000000u
#define LNH_LMP_RX_CTRL_REMOVE      0x1u

#endif
