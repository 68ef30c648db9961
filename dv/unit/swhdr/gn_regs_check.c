/* ============================================================================
 * gn_regs_check.c : register header against the spec and gn_pkg
 * ============================================================================ */

#include <ctype.h>
#include <stddef.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gn_regs.h"

/* ============================================================================
 * Spec values, compile time
 * ============================================================================ */

#define SPEC(expr) _Static_assert(expr, #expr)

SPEC(GN_REG_ID == 0x000 && GN_REG_VERSION == 0x004 && GN_REG_CONFIG == 0x008);
SPEC(GN_REG_CTRL == 0x010 && GN_REG_STATUS == 0x014);
SPEC(GN_REG_CMD_BASE == 0x020 && GN_REG_CMD_SIZE == 0x024);
SPEC(GN_REG_CMD_TAIL == 0x028 && GN_REG_CMD_HEAD == 0x02C);
SPEC(GN_REG_CPL_BASE == 0x030 && GN_REG_CPL_SIZE == 0x034);
SPEC(GN_REG_CPL_TAIL == 0x038 && GN_REG_CPL_HEAD == 0x03C);
SPEC(GN_REG_MSI_ADDR_LO == 0x040 && GN_REG_MSI_ADDR_HI == 0x044);
SPEC(GN_REG_MSI_DATA == 0x048);
SPEC(GN_REG_IRQ_STATUS == 0x050 && GN_REG_IRQ_MASK == 0x054);
SPEC(GN_REG_IRQ_COAL_COUNT == 0x058 && GN_REG_IRQ_COAL_TIMER == 0x05C);
SPEC(GN_REG_WATCHDOG == 0x060);
SPEC(GN_REG_ERR_COUNT == 0x070 && GN_REG_ERR_OVERFLOW == 0x074);
SPEC(GN_REG_ERR_POP == 0x078);
SPEC(GN_REG_ERR_REC0 == 0x080 && GN_REG_ERR_REC1 == 0x084);
SPEC(GN_REG_ERR_REC2 == 0x088 && GN_REG_ERR_REC3 == 0x08C);
SPEC(GN_REG_ECC_CORRECTED == 0x090);
SPEC(GN_REG_SEM(0) == 0x100 && GN_REG_SEM(31) == 0x17C);
SPEC(GN_REG_PERF_LO(0) == 0x400 && GN_REG_PERF_HI(0) == 0x404);
SPEC(GN_REG_PERF_LO(GN_PERF_PU_MACS(15)) == 0x400 + 8 * 65);
SPEC(GN_PERF_PU_BUSY(3) == 14 && GN_PERF_PU_RD_BYTES(0) == 3);
SPEC(GN_PERF_CMDS_FAILED == 120 && GN_PERF_ANY_CRITICAL == 123);
SPEC(GN_PERF_PU_WEIGHT_STALL(0) == 128 && GN_PERF_PU_ITEMS_DONE(15) == 191);
SPEC(GN_REG_PERF_LO(GN_PERF_PU_ITEMS_DONE(15)) == 0x9F8);
SPEC(GN_REG_THERM_WARN == 0x0A0 && GN_REG_THERM_THROTTLE == 0x0A4);
SPEC(GN_REG_THERM_CRIT == 0x0A8 && GN_REG_THERM_DUTY == 0x0AC);
SPEC(GN_REG_THERM_STATE_WARN == 0x0B0 && GN_REG_THERM_STATE_THROT == 0x0B4);
SPEC(GN_REG_THERM_STATE_CRIT == 0x0B8);
SPEC(GN_REG_THERM_CODE(0) == 0x0C0 && GN_REG_THERM_CODE(15) == 0x0FC);
SPEC(GN_THERM_WARN_RESET == ((480u << 16) | 500u));
SPEC(GN_THERM_THROTTLE_RESET == ((520u << 16) | 540u));
SPEC(GN_THERM_CRIT_RESET == ((560u << 16) | 580u));
SPEC(GN_THERM_CODE_OF_CELSIUS(85) == 500 && GN_THERM_CODE_OF_CELSIUS(105) == 580);
SPEC(GN_THERM_DUTY_RESET == 8 && GN_THERM_WINDOW == 16);

SPEC(GN_ID_VALUE == 0x474E4D50 && GN_VERSION_VALUE == 0x00010200);
SPEC(GN_VERSION_FIRST == 0x00010000 && GN_VERSION_STROBED_BYTES == 0x00010100);
SPEC(GN_VERSION_GATHER_LAYOUT == GN_VERSION_VALUE);
SPEC(GN_VEC_Y_LAYOUT_SHIFT == 24 && GN_VEC_Y_LAYOUT_WIDTH == 2);
SPEC(GN_VEC_Y_LAYOUT_ROWS == 0 && GN_VEC_Y_LAYOUT_COLUMN == 1 && GN_VEC_Y_LAYOUT_PIECES == 2);
SPEC(GN_STATUS_RESET_VALUE == GN_STATUS_IDLE);
SPEC(GN_CTRL_ENABLE == 0x1 && GN_CTRL_HALT == 0x2);
SPEC(GN_CTRL_ENG_RESET == 0x4 && GN_CTRL_CLEAR_ERROR == 0x8);
SPEC(GN_IRQ_COMPLETION == 0x01 && GN_IRQ_ERROR == 0x02);
SPEC(GN_IRQ_THERMAL == 0x04 && GN_IRQ_MSI_ERROR == 0x08);
SPEC(GN_IRQ_CPL_FULL == 0x10);

SPEC(GN_CMD_SLOT_BYTES == 128 && GN_CPL_REC_BYTES == 32);
SPEC(GN_CMD_SIZE_MAX == 128 && GN_CPL_SIZE_MAX == 512);
SPEC(GN_RING_BYTES == 16384);

SPEC(sizeof(gn_cmd_slot_t) == 128);
SPEC(sizeof(gn_cpl_rec_t) == 32);
SPEC(offsetof(gn_cpl_rec_t, tag) == 0);
SPEC(offsetof(gn_cpl_rec_t, seq) == 8);
SPEC(offsetof(gn_cpl_rec_t, opcode) == 12);
SPEC(offsetof(gn_cpl_rec_t, status_phase) == 13);
SPEC(offsetof(gn_cpl_rec_t, err_code) == 14);
SPEC(offsetof(gn_cpl_rec_t, err_pu_mask) == 16);
SPEC(offsetof(gn_cpl_rec_t, cycles) == 20);
SPEC(offsetof(gn_cpl_rec_t, err_addr) == 24);

/* ============================================================================
 * Check bookkeeping
 * ============================================================================ */

static int passed;
static int failed;

static void check(int condition, const char *what, unsigned long long got,
                  unsigned long long want) {
  if (condition) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s: got 0x%llx, expected 0x%llx\n", what, got, want);
  }
}

static void check_eq(const char *what, unsigned long long got,
                     unsigned long long want) {
  check(got == want, what, got, want);
}

/* ============================================================================
 * Package reader
 * ============================================================================ */

#define MAX_SYMBOLS 512
#define NAME_BYTES 64

struct symbol {
  char name[NAME_BYTES];
  unsigned long long value;
};

static struct symbol symbols[MAX_SYMBOLS];
static int symbol_count;
static char *package_text;

static void add_symbol(const char *name, unsigned long long value) {
  if (symbol_count == MAX_SYMBOLS) {
    printf("FAIL package reader: symbol table full\n");
    failed++;
    return;
  }
  snprintf(symbols[symbol_count].name, NAME_BYTES, "%s", name);
  symbols[symbol_count].value = value;
  symbol_count++;
}

static int find_symbol(const char *name, unsigned long long *value) {
  for (int i = 0; i < symbol_count; i++) {
    if (strcmp(symbols[i].name, name) == 0) {
      *value = symbols[i].value;
      return 1;
    }
  }
  return 0;
}

/* SystemVerilog literal: 16'h002C, 8'h0A, 3'd2, 32'h474E_4D50 or 42 */
static int parse_literal(const char *text, unsigned long long *value) {
  char digits[64];
  int base = 10;
  const char *tick = strchr(text, '\'');
  const char *start = text;
  size_t used = 0;

  if (tick != NULL) {
    char radix = (char)tolower((unsigned char)tick[1]);
    base = radix == 'h' ? 16 : radix == 'b' ? 2 : radix == 'd' ? 10 : 0;
    if (base == 0) {
      return 0;
    }
    start = tick + 2;
  }
  for (const char *c = start; *c != '\0' && used + 1 < sizeof digits; c++) {
    if (*c == '_') {
      continue;
    }
    if (!isxdigit((unsigned char)*c)) {
      break;
    }
    digits[used++] = *c;
  }
  digits[used] = '\0';
  if (used == 0) {
    return 0;
  }
  *value = strtoull(digits, NULL, base);
  return 1;
}

/* width of [Hi:Lo] where Hi is a number, a name or Name-1 */
static int parse_range_width(const char *range, unsigned long long *width) {
  char high[NAME_BYTES];
  unsigned long long number;
  int minus_one = 0;
  size_t used = 0;

  while (*range == ' ') {
    range++;
  }
  while (*range != '\0' && *range != ':' && *range != '-' &&
         used + 1 < sizeof high) {
    if (*range != ' ') {
      high[used++] = *range;
    }
    range++;
  }
  high[used] = '\0';
  if (strncmp(range, "-1", 2) == 0) {
    minus_one = 1;
  }
  if (isdigit((unsigned char)high[0])) {
    number = strtoull(high, NULL, 10);
  } else if (!find_symbol(high, &number)) {
    return 0;
  }
  *width = minus_one ? number : number + 1;
  return 1;
}

static void read_symbols(void) {
  char *copy = strdup(package_text);
  int in_enum = 0;
  unsigned long long enum_width = 0;

  for (char *line = strtok(copy, "\n"); line != NULL;
       line = strtok(NULL, "\n")) {
    char name[NAME_BYTES];
    char literal[NAME_BYTES];
    char *cursor;
    unsigned long long value;

    /* localparam ... Name = literal; */
    cursor = strstr(line, "localparam");
    if (cursor != NULL && strchr(line, '=') != NULL &&
        strstr(line, "gn_cfg_t") == NULL) {
      char *equals = strchr(line, '=');
      char *end = equals;
      while (end > line && end[-1] == ' ') {
        end--;
      }
      char *begin = end;
      while (begin > line && (isalnum((unsigned char)begin[-1]) ||
                              begin[-1] == '_')) {
        begin--;
      }
      snprintf(name, sizeof name, "%.*s", (int)(end - begin), begin);
      if (sscanf(equals + 1, " %63[0-9a-fA-FhHdDbB_']", literal) == 1 &&
          parse_literal(literal, &value)) {
        add_symbol(name, value);
      }
      continue;
    }

    /* typedef enum logic [N:0] { opens an enum */
    cursor = strstr(line, "typedef enum logic");
    if (cursor != NULL) {
      char *bracket = strchr(cursor, '[');
      enum_width = 1;
      if (bracket != NULL && !parse_range_width(bracket + 1, &enum_width)) {
        printf("FAIL package reader: enum width not parsed: %s\n", line);
        failed++;
      }
      in_enum = 1;
      continue;
    }

    /* } gn_x_e; closes it and names its width */
    if (in_enum && sscanf(line, " } %63[a-z0-9_];", name) == 1) {
      add_symbol(name, enum_width);
      in_enum = 0;
      continue;
    }

    /* Member = literal, inside an enum */
    if (in_enum &&
        sscanf(line, " %63[A-Za-z0-9_] = %63[0-9a-fA-FhHdDbB_']", name,
               literal) == 2 &&
        parse_literal(literal, &value)) {
      add_symbol(name, value);
    }
  }
  free(copy);
}

/* ============================================================================
 * Packed struct layout
 * ============================================================================ */

#define MAX_FIELDS 32

struct field {
  char name[NAME_BYTES];
  unsigned long long width;
  unsigned long long lsb;
};

struct layout {
  int count;
  unsigned long long total;
  struct field field[MAX_FIELDS];
};

/* last field declared sits at bit 0 */
static int read_struct(const char *type_name, struct layout *layout) {
  char closing[NAME_BYTES + 4];
  char *end;
  char *begin;
  char *copy;

  snprintf(closing, sizeof closing, "} %s;", type_name);
  end = strstr(package_text, closing);
  if (end == NULL) {
    return 0;
  }
  begin = end;
  while (begin > package_text && strncmp(begin, "struct packed", 13) != 0) {
    begin--;
  }
  begin = strchr(begin, '{');
  if (begin == NULL || begin > end) {
    return 0;
  }
  copy = strndup(begin + 1, (size_t)(end - begin - 1));
  layout->count = 0;

  for (char *line = strtok(copy, "\n"); line != NULL;
       line = strtok(NULL, "\n")) {
    char type[NAME_BYTES];
    char name[NAME_BYTES];
    unsigned long long width = 1;
    char *bracket = strchr(line, '[');

    if (bracket != NULL) {
      char *close = strchr(bracket, ']');
      if (close == NULL || !parse_range_width(bracket + 1, &width) ||
          sscanf(close + 1, " %63[A-Za-z0-9_];", name) != 1) {
        free(copy);
        return 0;
      }
    } else if (sscanf(line, " %63s %63[A-Za-z0-9_];", type, name) == 2) {
      if (strcmp(type, "logic") != 0 && !find_symbol(type, &width)) {
        free(copy);
        return 0;
      }
    } else {
      continue;
    }
    if (layout->count == MAX_FIELDS) {
      free(copy);
      return 0;
    }
    snprintf(layout->field[layout->count].name, NAME_BYTES, "%s", name);
    layout->field[layout->count].width = width;
    layout->count++;
  }
  free(copy);

  layout->total = 0;
  for (int i = layout->count - 1; i >= 0; i--) {
    layout->field[i].lsb = layout->total;
    layout->total += layout->field[i].width;
  }
  return layout->count > 0;
}

static void check_field(const struct layout *layout, const char *type_name,
                        const char *field_name, unsigned long long lsb,
                        unsigned long long width) {
  char what[160];
  for (int i = 0; i < layout->count; i++) {
    if (strcmp(layout->field[i].name, field_name) == 0) {
      snprintf(what, sizeof what, "%s.%s lsb", type_name, field_name);
      check_eq(what, layout->field[i].lsb, lsb);
      snprintf(what, sizeof what, "%s.%s width", type_name, field_name);
      check_eq(what, layout->field[i].width, width);
      return;
    }
  }
  printf("FAIL %s.%s: field not found in the package\n", type_name,
         field_name);
  failed++;
}

static void check_struct(const char *type_name, unsigned long long total,
                         const struct field *expected, int count) {
  struct layout layout;
  char what[160];
  if (!read_struct(type_name, &layout)) {
    printf("FAIL %s: struct not found or not parsed\n", type_name);
    failed++;
    return;
  }
  snprintf(what, sizeof what, "%s total width", type_name);
  check_eq(what, layout.total, total);
  for (int i = 0; i < count; i++) {
    check_field(&layout, type_name, expected[i].name, expected[i].lsb,
                expected[i].width);
  }
}

/* ============================================================================
 * Header against package
 * ============================================================================ */

struct constant {
  const char *name;
  unsigned long long value;
};

static const struct constant package_constants[] = {
    {"RegId", GN_REG_ID},
    {"RegVersion", GN_REG_VERSION},
    {"RegConfig", GN_REG_CONFIG},
    {"RegCtrl", GN_REG_CTRL},
    {"RegStatus", GN_REG_STATUS},
    {"RegCmdBase", GN_REG_CMD_BASE},
    {"RegCmdSize", GN_REG_CMD_SIZE},
    {"RegCmdTail", GN_REG_CMD_TAIL},
    {"RegCmdHead", GN_REG_CMD_HEAD},
    {"RegCplBase", GN_REG_CPL_BASE},
    {"RegCplSize", GN_REG_CPL_SIZE},
    {"RegCplTail", GN_REG_CPL_TAIL},
    {"RegCplHead", GN_REG_CPL_HEAD},
    {"RegMsiAddrLo", GN_REG_MSI_ADDR_LO},
    {"RegMsiAddrHi", GN_REG_MSI_ADDR_HI},
    {"RegMsiData", GN_REG_MSI_DATA},
    {"RegIrqStatus", GN_REG_IRQ_STATUS},
    {"RegIrqMask", GN_REG_IRQ_MASK},
    {"RegIrqCoalCount", GN_REG_IRQ_COAL_COUNT},
    {"RegIrqCoalTimer", GN_REG_IRQ_COAL_TIMER},
    {"RegWatchdog", GN_REG_WATCHDOG},
    {"RegErrCount", GN_REG_ERR_COUNT},
    {"RegErrOverflow", GN_REG_ERR_OVERFLOW},
    {"RegErrPop", GN_REG_ERR_POP},
    {"RegErrRec0", GN_REG_ERR_REC0},
    {"RegErrRec1", GN_REG_ERR_REC1},
    {"RegErrRec2", GN_REG_ERR_REC2},
    {"RegErrRec3", GN_REG_ERR_REC3},
    {"RegEccCorrected", GN_REG_ECC_CORRECTED},
    {"RegSemBase", GN_REG_SEM_BASE},
    {"RegPerfBase", GN_REG_PERF_BASE},
    {"GnIdValue", GN_ID_VALUE},
    {"GnVersionValue", GN_VERSION_VALUE},
    {"CtrlEnable", 0},
    {"CtrlHalt", 1},
    {"CtrlEngReset", 2},
    {"CtrlClearError", 3},
    {"StatusBusy", 0},
    {"StatusErrHalt", 1},
    {"StatusEngReset", 2},
    {"StatusIdle", 3},
    {"IrqCompletion", 0},
    {"IrqError", 1},
    {"IrqThermal", 2},
    {"IrqMsiError", 3},
    {"IrqCplFull", 4},
    {"CmdSlotBytes", GN_CMD_SLOT_BYTES},
    {"CplRecBytes", GN_CPL_REC_BYTES},
    {"MaxPu", GN_MAX_PU},
    {"SlotWordHdr", GN_SLOT_WORD_HDR},
    {"SlotWordTag", GN_SLOT_WORD_TAG},
    {"SlotWordSem", GN_SLOT_WORD_SEM},
    {"GemmWordDims", GN_GEMM_WORD_DIMS},
    {"GemmWordMode", GN_GEMM_WORD_MODE},
    {"GemmWordXAddr", GN_GEMM_WORD_X_ADDR},
    {"GemmWordWAddr", GN_GEMM_WORD_W_ADDR},
    {"GemmWordWsAddr", GN_GEMM_WORD_WS_ADDR},
    {"GemmWordRAddr", GN_GEMM_WORD_R_ADDR},
    {"GemmWordYAddr", GN_GEMM_WORD_Y_ADDR},
    {"GemmWordStrides", GN_GEMM_WORD_STRIDES},
    {"GemmWordRStride", GN_GEMM_WORD_R_STRIDE},
    {"SemWordBody", GN_SEM_WORD_BODY},
    {"OpNop", GN_OP_NOP},
    {"OpGemm", GN_OP_GEMM},
    {"OpAttention", GN_OP_ATTENTION},
    {"OpVector", GN_OP_VECTOR},
    {"OpReduce", GN_OP_REDUCE},
    {"OpBroadcast", GN_OP_BROADCAST},
    {"OpShift", GN_OP_SHIFT},
    {"OpMoe", GN_OP_MOE},
    {"OpBarrier", GN_OP_BARRIER},
    {"OpSemaphore", GN_OP_SEMAPHORE},
    {"DtInt8", GN_DTYPE_INT8},
    {"DtFp8E4m3", GN_DTYPE_FP8E4M3},
    {"OfmtFp32", GN_OFMT_FP32},
    {"OfmtBf16", GN_OFMT_BF16},
    {"OfmtFp8", GN_OFMT_FP8E4M3},
    {"OfmtInt8", GN_OFMT_INT8},
    {"DfAuto", GN_DF_AUTO},
    {"DfOs", GN_DF_OS},
    {"DfIs", GN_DF_IS},
    {"PolAuto", GN_POL_AUTO},
    {"PolSingle", GN_POL_SINGLE},
    {"PolOsS", GN_POL_OS_S},
    {"PolIsS", GN_POL_IS_S},
    {"PolOsSt", GN_POL_OS_ST},
    {"PolIsSt", GN_POL_IS_ST},
    {"SemAdd", GN_SEM_ADD},
    {"SemWait", GN_SEM_WAIT},
    {"StatusOk", GN_STATUS_OK},
    {"StatusFailed", GN_STATUS_FAILED},
    {"StatusAborted", GN_STATUS_ABORTED},
    {"StatusUnsupported", GN_STATUS_UNSUPPORTED},
    {"ErrNone", GN_ERR_NONE},
    {"ErrRdSlverr", GN_ERR_RD_SLVERR},
    {"ErrRdDecerr", GN_ERR_RD_DECERR},
    {"ErrWrSlverr", GN_ERR_WR_SLVERR},
    {"ErrWrDecerr", GN_ERR_WR_DECERR},
    {"ErrEccUncorr", GN_ERR_ECC_UNCORR},
    {"ErrIllegalCmd", GN_ERR_ILLEGAL_CMD},
    {"ErrWatchdog", GN_ERR_WATCHDOG},
    {"ErrThermalCrit", GN_ERR_THERMAL_CRIT},
    {"ErrLinkPoison", GN_ERR_LINK_POISON},
    {"ErrMsiWrite", GN_ERR_MSI_WRITE},
};

static void check_package_constants(void) {
  size_t count = sizeof package_constants / sizeof package_constants[0];
  for (size_t i = 0; i < count; i++) {
    unsigned long long value;
    if (!find_symbol(package_constants[i].name, &value)) {
      printf("FAIL %s: not found in the package\n", package_constants[i].name);
      failed++;
      continue;
    }
    check_eq(package_constants[i].name, value, package_constants[i].value);
  }
}

static void check_package_layouts(void) {
  static const struct field header[] = {
      {"opcode", GN_HDR_OPCODE_WIDTH, GN_HDR_OPCODE_SHIFT},
      {"irq", 1, GN_HDR_IRQ_SHIFT},
      {"sem_wait_en", 1, GN_HDR_SEM_WAIT_EN_SHIFT},
      {"sem_signal_en", 1, GN_HDR_SEM_SIGNAL_EN_SHIFT},
      {"sem_wait_idx", GN_HDR_SEM_IDX_WIDTH, GN_HDR_SEM_WAIT_IDX_SHIFT},
      {"sem_signal_idx", GN_HDR_SEM_IDX_WIDTH, GN_HDR_SEM_SIGNAL_IDX_SHIFT},
      {"pu_mask", GN_HDR_PU_MASK_WIDTH, GN_HDR_PU_MASK_SHIFT},
      {"dataflow", GN_HDR_DATAFLOW_WIDTH, GN_HDR_DATAFLOW_SHIFT},
      {"policy", GN_HDR_POLICY_WIDTH, GN_HDR_POLICY_SHIFT},
  };
  static const struct field sem[] = {
      {"sem_wait_value", 32, GN_SEM_WAIT_VALUE_SHIFT},
      {"sem_signal_amount", 32, GN_SEM_SIGNAL_AMOUNT_SHIFT},
  };
  static const struct field dims[] = {
      {"m", GN_GEMM_M_WIDTH, GN_GEMM_M_SHIFT},
      {"k", GN_GEMM_K_WIDTH, GN_GEMM_K_SHIFT},
      {"n", GN_GEMM_N_WIDTH, GN_GEMM_N_SHIFT},
  };
  static const struct field mode[] = {
      {"dtype", GN_GEMM_DTYPE_WIDTH, GN_GEMM_DTYPE_SHIFT},
      {"out_fmt", GN_GEMM_OUT_FMT_WIDTH, GN_GEMM_OUT_FMT_SHIFT},
      {"residual_en", 1, GN_GEMM_RESIDUAL_EN_SHIFT},
      {"residual_bf16", 1, GN_GEMM_RESIDUAL_BF16_SHIFT},
      {"x_gather", 1, GN_GEMM_X_GATHER_SHIFT},
      {"x_scale", 32, GN_GEMM_X_SCALE_SHIFT},
  };
  static const struct field sem_body[] = {
      {"value", 32, GN_SEM_VALUE_SHIFT},
      {"op", GN_SEM_OP_WIDTH, GN_SEM_OP_SHIFT},
      {"idx", GN_SEM_IDX_WIDTH, GN_SEM_IDX_SHIFT},
  };
  static const struct field cpl[] = {
      {"tag", 64, 8 * GN_CPL_OFF_TAG},
      {"seq", 32, 8 * GN_CPL_OFF_SEQ},
      {"opcode", 8, 8 * GN_CPL_OFF_OPCODE},
      {"status", 3, 8 * GN_CPL_OFF_STATUS},
      {"phase", 1, 8 * GN_CPL_OFF_STATUS + 7},
      {"err_code", 8, 8 * GN_CPL_OFF_ERR_CODE},
      {"err_pu_mask", 16, 8 * GN_CPL_OFF_ERR_PU_MASK},
      {"cycles", 32, 8 * GN_CPL_OFF_CYCLES},
      {"err_addr", 64, 8 * GN_CPL_OFF_ERR_ADDR},
  };
  static const struct field err[] = {
      {"code", 8, GN_ERR_REC0_CODE_SHIFT},
      {"opcode", 8, GN_ERR_REC0_OPCODE_SHIFT},
      {"pu", 8, GN_ERR_REC0_PU_SHIFT},
      {"seq", 32, 32},
      {"addr", 64, 64},
  };
#define COUNT(a) ((int)(sizeof(a) / sizeof((a)[0])))
  check_struct("gn_cmd_hdr_t", 64, header, COUNT(header));
  check_struct("gn_cmd_sem_t", 64, sem, COUNT(sem));
  check_struct("gn_gemm_dims_t", 64, dims, COUNT(dims));
  check_struct("gn_gemm_mode_t", 64, mode, COUNT(mode));
  check_struct("gn_sem_body_t", 64, sem_body, COUNT(sem_body));
  check_struct("gn_cpl_rec_t", 8 * GN_CPL_REC_BYTES, cpl, COUNT(cpl));
  check_struct("gn_err_rec_t", 128, err, COUNT(err));
#undef COUNT
}

/* ============================================================================
 * Byte images against the spec tables
 * ============================================================================ */

static void store_le(uint8_t *bytes, uint64_t value) {
  for (int i = 0; i < 8; i++) {
    bytes[i] = (uint8_t)(value >> (8 * i));
  }
}

static void check_slot_image(void) {
  uint8_t image[GN_CMD_SLOT_BYTES];
  gn_cmd_slot_t slot;
  uint64_t header;

  memset(&slot, 0, sizeof slot);
  header = gn_hdr(GN_OP_GEMM, 0xA5C3u, GN_DF_IS, GN_POL_OS_S) |
           GN_FIELD(1u, GN_HDR_IRQ_SHIFT, 1u) | gn_hdr_sem_wait(0x11u) |
           gn_hdr_sem_signal(0x1Eu);
  slot.word[GN_SLOT_WORD_HDR] = header;
  slot.word[GN_SLOT_WORD_SEM] = 0x89ABCDEF01234567ull;
  slot.word[GN_GEMM_WORD_DIMS] = gn_gemm_dims(32u, 16384u, 0x00012345u);
  slot.word[GN_GEMM_WORD_MODE] =
      gn_gemm_mode(GN_DTYPE_FP8E4M3, GN_OFMT_INT8, 1u, 1u, 0x3F800000u);
  for (unsigned w = 0; w < GN_CMD_SLOT_WORDS; w++) {
    store_le(&image[8 * w], slot.word[w]);
  }

  /* header, spec bit table */
  check_eq("hdr byte 0 opcode", image[0], 0x01);
  check_eq("hdr byte 1 irq, wait, signal", image[1], 0x07);
  check_eq("hdr byte 2 wait idx", image[2], 0x11);
  check_eq("hdr byte 3 signal idx", image[3], 0x1E);
  check_eq("hdr bytes 4-5 pu mask", image[4] | (image[5] << 8), 0xA5C3);
  check_eq("hdr byte 6 dataflow, policy", image[6], 0x02 | (0x2 << 2));
  check_eq("hdr byte 7", image[7], 0x00);
  check_eq("hdr reserved bits clear", header & GN_HDR_RESERVED_MASK, 0);
  check_eq("hdr reserved mask covers the gaps",
           GN_HDR_RESERVED_MASK | 0x001FFFFF1F1F07FFull, ~0ull);

  /* word 2 */
  check_eq("sem wait value at byte 16", image[16], 0x67);
  check_eq("sem signal amount at byte 20", image[20], 0xEF);

  /* GEMM word 3 and 4 */
  check_eq("gemm M at bytes 24-25", image[24] | (image[25] << 8), 32);
  check_eq("gemm K at bytes 26-27", image[26] | (image[27] << 8), 16384);
  check_eq("gemm N at bytes 28-31",
           image[28] | (image[29] << 8) | (image[30] << 16) |
               ((uint32_t)image[31] << 24),
           0x00012345);
  check_eq("gemm byte 32 dtype, out fmt", image[32], 0x01 | (0x3 << 4));
  check_eq("gemm byte 33 residual flags", image[33], 0x03);
  check_eq("gemm x scale at bytes 36-39",
           image[36] | (image[37] << 8) | (image[38] << 16) |
               ((uint32_t)image[39] << 24),
           0x3F800000);
  check_eq("gemm mode reserved clear",
           slot.word[GN_GEMM_WORD_MODE] & GN_GEMM_MODE_RESERVED_MASK, 0);
  check_eq("gemm x gather is bit 10 of word 4",
           GN_GEMM_X_GATHER & ~GN_GEMM_MODE_RESERVED_MASK, 0x400);

  /* SEMAPHORE body */
  uint64_t body = gn_sem_body(GN_SEM_WAIT, 31u, 0xDEADBEEFu);
  check_eq("sem body value", body & 0xFFFFFFFFull, 0xDEADBEEF);
  check_eq("sem body op bits 33:32", (body >> 32) & 0x3, GN_SEM_WAIT);
  check_eq("sem body idx bits 42:38", (body >> 38) & 0x1F, 31);
  check_eq("sem body reserved clear", body & GN_SEM_BODY_RESERVED_MASK, 0);
  check_eq("sem body reserved mask covers the gaps",
           GN_SEM_BODY_RESERVED_MASK | 0x000007C3FFFFFFFFull, ~0ull);
}

static void check_completion_image(void) {
  static const uint8_t image[GN_CPL_REC_BYTES] = {
      0x08, 0x07, 0x06, 0x05, 0x04, 0x03, 0x02, 0x01, /* tag */
      0x44, 0x33, 0x22, 0x11,                         /* seq */
      0x01,                                           /* opcode */
      0x81,                                           /* phase, FAILED */
      0x03,                                           /* err code */
      0x00,                                           /* reserved */
      0x20, 0x80,                                     /* err PU mask */
      0x00, 0x00,                                     /* reserved */
      0x10, 0x27, 0x00, 0x00,                         /* cycles */
      0x00, 0x01, 0x00, 0xC0, 0x00, 0x00, 0x00, 0x00, /* err addr */
  };
  gn_cpl_rec_t record;
  memcpy(&record, image, sizeof record);

  check_eq("cpl tag", record.tag, 0x0102030405060708ull);
  check_eq("cpl seq", record.seq, 0x11223344);
  check_eq("cpl opcode", record.opcode, GN_OP_GEMM);
  check_eq("cpl status", record.status_phase & GN_CPL_STATUS_MASK,
           GN_STATUS_FAILED);
  check_eq("cpl phase", (record.status_phase & GN_CPL_PHASE) != 0, 1);
  check_eq("cpl err code", record.err_code, GN_ERR_WR_SLVERR);
  check_eq("cpl err PU mask", record.err_pu_mask, 0x8020);
  check_eq("cpl cycles", record.cycles, 10000);
  check_eq("cpl err addr", record.err_addr, 0xC0000100ull);
}

/* ============================================================================
 * Main
 * ============================================================================ */

int main(int argc, char **argv) {
  FILE *file;
  long size;

  if (argc != 2) {
    fprintf(stderr, "usage: %s path/to/gn_pkg.sv\n", argv[0]);
    printf("0 passed, 1 failed\n");
    return 1;
  }
  file = fopen(argv[1], "rb");
  if (file == NULL || fseek(file, 0, SEEK_END) != 0 || (size = ftell(file)) <= 0) {
    printf("FAIL cannot read %s\n", argv[1]);
    printf("0 passed, 1 failed\n");
    return 1;
  }
  rewind(file);
  package_text = calloc((size_t)size + 1, 1);
  if (package_text == NULL || fread(package_text, 1, (size_t)size, file) != (size_t)size) {
    printf("FAIL cannot read %s\n", argv[1]);
    printf("0 passed, 1 failed\n");
    return 1;
  }
  fclose(file);

  read_symbols();
  check_package_constants();
  check_package_layouts();
  check_slot_image();
  check_completion_image();

  printf("%d passed, %d failed\n", passed, failed);
  free(package_text);
  return failed == 0 ? 0 : 1;
}
