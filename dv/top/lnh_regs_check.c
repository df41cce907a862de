#include <stdio.h>

#include "lnh_regs.h"

static int failures;

static void check(const char *name, unsigned value, unsigned expected) {
  if (value != expected) {
    if (failures == 0) printf("FAIL regs_header: %s is %08Xh, the specification gives %08Xh\n", name, value, expected);
    else printf("  also %s is %08Xh, expected %08Xh\n", name, value, expected);
    failures++;
  }
}

#define CHECK(name, expected) check(#name, (unsigned)(name), (unsigned)(expected))

int main(void) {
  /* register map */
  CHECK(LNH_ID, 0x000);
  CHECK(LNH_BUILD, 0x004);
  CHECK(LNH_HUB_CFG, 0x010);
  CHECK(LNH_US_CYCLES, 0x014);
  CHECK(LNH_TT_PERIODIC, 0x018);
  CHECK(LNH_TYPE2_WAIT, 0x01C);
  CHECK(LNH_CUT_LINES, 0x020);
  CHECK(LNH_IDLE_US, 0x024);
  CHECK(LNH_ITP_UNIT, 0x028);
  CHECK(LNH_PORT_RETRAIN, 0x040);
  CHECK(LNH_PORT_STATE, 0x044);
  CHECK(LNH_PORT_CHANGE, 0x048);
  CHECK(LNH_LMP_STATE, 0x04C);
  CHECK(LNH_IRQ_STATUS, 0x050);
  CHECK(LNH_IRQ_ENABLE, 0x054);
  CHECK(LNH_UP_LINK, 0x058);
  CHECK(LNH_UP_LINK_STATE_MASK, 0x07);
  CHECK(LNH_UP_LINK_GEN2_MASK, 0x08);
  CHECK(LNH_UP_LINK_X2_MASK, 0x10);
  CHECK(LNH_MISROUTE, 0x060);
  CHECK(LNH_ITP_DROP, 0x064);
  CHECK(LNH_HS_DROP, 0x06C);
  CHECK(LNH_MBX_TX_HDR(2), 0x308);
  CHECK(LNH_MBX_TX_INFO, 0x30C);
  CHECK(LNH_MBX_TX_DATA, 0x310);
  CHECK(LNH_MBX_TX_CTRL, 0x314);
  CHECK(LNH_MBX_TX_STATUS, 0x318);
  CHECK(LNH_MBX_RX_HDR(2), 0x328);
  CHECK(LNH_MBX_RX_INFO, 0x32C);
  CHECK(LNH_MBX_RX_DATA, 0x330);
  CHECK(LNH_MBX_RX_CTRL, 0x334);
  CHECK(LNH_LMP_CAP_DW(2), 0x508);
  CHECK(LNH_LMP_CFG_DW(2), 0x518);
  CHECK(LNH_LMP_RSP_DW(2), 0x528);
  CHECK(LNH_LMP_TX_DW(2), 0x548);
  CHECK(LNH_LMP_TX_CTRL, 0x54C);
  CHECK(LNH_LMP_TX_STATUS, 0x550);
  CHECK(LNH_LMP_RX_DW(2), 0x568);
  CHECK(LNH_LMP_RX_INFO, 0x56C);
  CHECK(LNH_LMP_RX_CTRL, 0x570);
  CHECK(LNH_ID_VALUE, 0x4C4E4801);

  /* port counters */
  CHECK(LNH_PORT_CNT(7, LNH_CNT_LPM_REJECT), 0x100 + 0x40 * 7 + 0x3C);
  CHECK(LNH_CNT_RECOVERY, 0x10);
  CHECK(LNH_CNT_LCMD_DROP, 0x18);
  CHECK(LNH_CNT_LPM_ENTRY, 0x38);
  CHECK(LNH_CNT_LPM_REJECT, 0x3C);

  /* LPM_CFG */
  CHECK(LNH_LPM_CFG(0), 0x400);
  CHECK(LNH_LPM_CFG(7), 0x41C);
  CHECK(LNH_LPM_U1_TIMEOUT_SHIFT, 0);
  CHECK(LNH_LPM_U1_TIMEOUT_MASK, 0x000000FF);
  CHECK(LNH_LPM_U2_TIMEOUT_SHIFT, 8);
  CHECK(LNH_LPM_U2_TIMEOUT_MASK, 0x0000FF00);
  CHECK(LNH_LPM_FORCE_PM_ACCEPT, 1u << 16);
  CHECK(LNH_LPM_U3_REQ, 1u << 17);
  CHECK(LNH_LPM_RESUME, 1u << 18);
  CHECK(LNH_LPM_U1_ENABLE, 1u << 19);
  CHECK(LNH_LPM_U2_ENABLE, 1u << 20);

  if (failures != 0) return 1;
  printf("PASS regs_header\n");
  return 0;
}
