#ifndef LNH_REF_H
#define LNH_REF_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* route decisions */
enum {
  LNH_REF_FORWARD = 0,
  LNH_REF_CONTROLLER = 1,
  LNH_REF_MISROUTE = 2,
  LNH_REF_DEFER = 3,
  LNH_REF_LMP_DROP = 4,
  LNH_REF_ITP_DROP = 5,
  LNH_REF_ITP = 6
};

/* delivery results */
enum {
  LNH_REF_OK = 0,
  LNH_REF_UNKNOWN = 1,
  LNH_REF_DUPLICATE = 2,
  LNH_REF_REORDER = 3,
  LNH_REF_LATE = 4
};

/* link states, same encoding as lnh_link_state_e */
enum {
  LNH_REF_DOWN = 0,
  LNH_REF_POLLING = 1,
  LNH_REF_U0 = 2,
  LNH_REF_U1 = 3,
  LNH_REF_U2 = 4,
  LNH_REF_U3 = 5,
  LNH_REF_RECOVERY = 6
};

#define LNH_REF_MAX_PORTS 8
#define LNH_REF_CONTROLLER_PORT 8

uint32_t lnh_ref_crc16(uint32_t dw0, uint32_t dw1, uint32_t dw2);
uint32_t lnh_ref_crc5(uint32_t bits);
uint32_t lnh_ref_crc32_start(void);
uint32_t lnh_ref_crc32_byte(uint32_t reg, uint8_t byte);
uint32_t lnh_ref_crc32_field(uint32_t reg);
int lnh_ref_selftest(void);

void lnh_ref_reset(int num_ds);
void lnh_ref_config(int depth, int depth_valid, int hub_addr, int tt_periodic);
void lnh_ref_port(int port, int state, int gen2, int x2);
void lnh_ref_up_type2(int buffers);
int lnh_ref_mode_ok(int gen2, int x2);
int lnh_ref_credit_max(int x2);
int lnh_ref_seq_window(int gen2);
int lnh_ref_pm_lc_us(int x2);
int lnh_ref_pm_entry_us(int x2);
int lnh_ref_lanes(int port);
int lnh_ref_rate(int port, int gen2, int x2);
int lnh_ref_hub_credits(int port, int gen2, int cls);
void lnh_ref_configured(int port, int configured);
void lnh_ref_power_mix(int on);
int lnh_ref_class(uint32_t dw0, uint32_t dw1);
int lnh_ref_route(int ingress, uint32_t dw0, uint32_t dw1, int *egress, int *copy, int *lcw_bits);

void lnh_ref_expect(int ingress, int egress, int cls, uint32_t id);
int lnh_ref_deliver(int egress, int cls, uint32_t id, int *ingress);
void lnh_ref_flush(int egress);
void lnh_ref_forget(uint32_t id);
int lnh_ref_pending(int egress);
uint32_t lnh_ref_oldest(int egress);
int lnh_ref_count(int what);
void lnh_ref_may_lose(uint32_t id);
int lnh_ref_state(uint32_t id, int *egress);

void lnh_ref_expect_itp(int egress, uint32_t id);
void lnh_ref_itp_supersede(int egress);
void lnh_ref_itp_unit(uint32_t unit);
int lnh_ref_itp_targets(int ingress);
int lnh_ref_itp_window(uint32_t corr_in, uint32_t cycles, int *low, int *high);

#ifdef __cplusplus
}
#endif

#endif
