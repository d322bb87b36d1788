/* =============================================================================
 * pbr_regs_dpi.c : register header values exported to the testbench
 * =============================================================================
 */

#include <stdint.h>

#include "../../../sw/pbr_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Access codes shared with tb_pbr_regs.sv */
enum { ACCESS_RO = 0, ACCESS_RW = 1, ACCESS_WO = 2 };

struct reg_entry {
  const char *name;
  uint32_t offset;
  int access;
};

struct constant_entry {
  const char *name;
  uint32_t value;
};

#define REG(name, access) {#name, PBR_REG_##name, access}
#define CONSTANT(name) {#name, PBR_##name}

static const struct reg_entry registers[] = {
    REG(ID, ACCESS_RO),
    REG(VERSION, ACCESS_RO),
    REG(BUILD0, ACCESS_RO),
    REG(BUILD1, ACCESS_RO),
    REG(N_SYMBOLS, ACCESS_RO),
    REG(N_ACCOUNTS, ACCESS_RO),
    REG(N_ORDERS, ACCESS_RO),
    REG(N_PAIRS, ACCESS_RO),
    REG(STATUS, ACCESS_RO),
    REG(KILL, ACCESS_RW),
    REG(SESSION_KILL, ACCESS_RW),
    REG(ACCOUNT_KILL, ACCESS_WO),
    {"SHADOW0", PBR_REG_SHADOW(0), ACCESS_RW},
    {"SHADOW1", PBR_REG_SHADOW(1), ACCESS_RW},
    {"SHADOW2", PBR_REG_SHADOW(2), ACCESS_RW},
    {"SHADOW3", PBR_REG_SHADOW(3), ACCESS_RW},
    {"SHADOW4", PBR_REG_SHADOW(4), ACCESS_RW},
    {"SHADOW5", PBR_REG_SHADOW(5), ACCESS_RW},
    {"SHADOW6", PBR_REG_SHADOW(6), ACCESS_RW},
    {"SHADOW7", PBR_REG_SHADOW(7), ACCESS_RW},
    {"SHADOW8", PBR_REG_SHADOW(8), ACCESS_RW},
    {"SHADOW9", PBR_REG_SHADOW(9), ACCESS_RW},
    {"SHADOW10", PBR_REG_SHADOW(10), ACCESS_RW},
    {"SHADOW11", PBR_REG_SHADOW(11), ACCESS_RW},
    {"SHADOW12", PBR_REG_SHADOW(12), ACCESS_RW},
    {"SHADOW13", PBR_REG_SHADOW(13), ACCESS_RW},
    {"SHADOW14", PBR_REG_SHADOW(14), ACCESS_RW},
    {"SHADOW15", PBR_REG_SHADOW(15), ACCESS_RW},
    REG(COMMIT, ACCESS_WO),
    REG(SYM_CMD, ACCESS_WO),
    REG(SYM_STATUS, ACCESS_RO),
    REG(CTL_OP, ACCESS_WO),
    REG(CTL_STATUS, ACCESS_RO),
    {"CTL_RESULT0", PBR_REG_CTL_RESULT(0), ACCESS_RO},
    {"CTL_RESULT7", PBR_REG_CTL_RESULT(7), ACCESS_RO},
    {"REASON_REJECTED0", PBR_REG_REASON_REJECTED(0), ACCESS_RO},
    {"REASON_REJECTED31", PBR_REG_REASON_REJECTED(31), ACCESS_RO},
    REG(REPORTS_APPLIED, ACCESS_RO),
    REG(REPORTS_UNMATCHED, ACCESS_RO),
    REG(REPORTS_OVERFILL, ACCESS_RO),
    REG(REPORTS_MALFORMED, ACCESS_RO),
    REG(REF_DROPPED, ACCESS_RO),
};

static const struct constant_entry constants[] = {
    CONSTANT(ID_VALUE),
    CONSTANT(VERSION_VALUE),
    CONSTANT(BUILD0_N_PORTS_SHIFT),
    CONSTANT(BUILD0_N_PORTS_MASK),
    CONSTANT(BUILD0_N_SESSIONS_SHIFT),
    CONSTANT(BUILD0_N_SESSIONS_MASK),
    CONSTANT(BUILD0_PRICE_W_SHIFT),
    CONSTANT(BUILD0_PRICE_W_MASK),
    CONSTANT(BUILD0_QTY_W_SHIFT),
    CONSTANT(BUILD0_QTY_W_MASK),
    CONSTANT(BUILD1_THROTTLE_EN),
    CONSTANT(BUILD1_PAIR_LIMIT_EN),
    CONSTANT(BUILD1_AUDIT_EN),
    CONSTANT(STATUS_INIT_DONE),
    CONSTANT(STATUS_KILL_PIN),
    CONSTANT(STATUS_KILL_GLOBAL),
    CONSTANT(KILL_GLOBAL),
    CONSTANT(ACCOUNT_KILL_ACCOUNT_MASK),
    CONSTANT(ACCOUNT_KILL_VALUE),
    CONSTANT(SHADOW_WORDS),
    CONSTANT(COMMIT_TABLE_SHIFT),
    CONSTANT(COMMIT_TABLE_MASK),
    CONSTANT(COMMIT_INDEX_SHIFT),
    CONSTANT(COMMIT_INDEX_MASK),
    CONSTANT(TABLE_ACCOUNT_ORDER),
    CONSTANT(TABLE_ACCOUNT_RISK),
    CONSTANT(TABLE_ACCOUNT_THROTTLE),
    CONSTANT(TABLE_SESSION_THROTTLE),
    CONSTANT(TABLE_SYMBOL_ATTR),
    CONSTANT(TABLE_TICK_CLASS),
    CONSTANT(TABLE_LOT_CLASS),
    CONSTANT(TABLE_STALE_LIMIT),
    CONSTANT(TABLE_REF_INVALIDATE),
    CONSTANT(TABLE_ACCOUNT_KILL),
    CONSTANT(SYM_CMD_MASK),
    CONSTANT(SYM_CMD_INSERT),
    CONSTANT(SYM_CMD_DELETE),
    CONSTANT(SYM_CMD_SET_CLASS),
    CONSTANT(SYM_STATUS_MASK),
    CONSTANT(SYM_STATUS_IDLE),
    CONSTANT(SYM_STATUS_BUSY),
    CONSTANT(SYM_STATUS_DONE),
    CONSTANT(SYM_STATUS_DUPLICATE),
    CONSTANT(SYM_STATUS_NOT_FOUND),
    CONSTANT(SYM_STATUS_FULL),
    CONSTANT(SYM_STATUS_BAD_INDEX),
    CONSTANT(CTL_OP_MASK),
    CONSTANT(CTL_READ_ACCOUNT),
    CONSTANT(CTL_READ_PAIR),
    CONSTANT(CTL_LOAD_POSITION),
    CONSTANT(CTL_READ_ORDER),
    CONSTANT(CTL_READ_THROTTLE),
    CONSTANT(CTL_STATUS_BUSY),
    CONSTANT(CTL_STATUS_OK),
    CONSTANT(CTL_RESULT_WORDS),
    CONSTANT(REASON_CODES),
    CONSTANT(RESP_OKAY),
    CONSTANT(RESP_SLVERR),
};

int pbr_regs_count(void) { return (int)(sizeof registers / sizeof registers[0]); }
const char *pbr_regs_name(int i) { return registers[i].name; }
int pbr_regs_offset(int i) { return (int)registers[i].offset; }
int pbr_regs_access(int i) { return registers[i].access; }

int pbr_constants_count(void) { return (int)(sizeof constants / sizeof constants[0]); }
const char *pbr_constants_name(int i) { return constants[i].name; }
int pbr_constants_value(int i) { return (int)constants[i].value; }

int pbr_regs_port_approved(int port) { return (int)PBR_REG_PORT_APPROVED(port); }
int pbr_regs_port_rejected(int port) { return (int)PBR_REG_PORT_REJECTED(port); }
int pbr_regs_reason_rejected(int reason) { return (int)PBR_REG_REASON_REJECTED(reason); }
int pbr_regs_ctl_result(int word) { return (int)PBR_REG_CTL_RESULT(word); }

#ifdef __cplusplus
}
#endif
