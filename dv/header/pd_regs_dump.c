#include <stdio.h>
#include <stdlib.h>

#include "pd_regs.h"

static int failed;

static void addr(const char *name, unsigned long address)
{
  printf("addr %s 0x%04lX\n", name, address);
}

static void addr_1(const char *name, int a, unsigned long address)
{
  printf("addr %s[%d] 0x%04lX\n", name, a, address);
}

static void addr_2(const char *name, int a, int b, unsigned long address)
{
  printf("addr %s[%d][%d] 0x%04lX\n", name, a, b, address);
}

/* a mask must be one run of ones starting at bit 0 */
static int mask_width(const char *what, unsigned long mask)
{
  int width = 0;

  while (width < 32 && ((mask >> width) & 1u)) {
    width++;
  }
  if (mask == 0 || (width < 32 && (mask >> width) != 0)) {
    fprintf(stderr, "%s: mask 0x%lX is not a run of ones from bit 0\n", what, mask);
    failed = 1;
  }
  return width;
}

static void field(const char *reg, const char *name, int shift, unsigned long mask)
{
  printf("field %s %s %d %d\n", reg, name, shift, mask_width(name, mask));
}

/* a single-bit field given as its value, (1u << n) */
static void bit(const char *reg, const char *name, unsigned long value)
{
  int shift = 0;

  if (value == 0 || (value & (value - 1)) != 0) {
    fprintf(stderr, "%s %s: 0x%lX is not a single bit\n", reg, name, value);
    failed = 1;
    return;
  }
  while (!((value >> shift) & 1u)) {
    shift++;
  }
  printf("field %s %s %d 1\n", reg, name, shift);
}

static void reset(const char *reg, const char *name, unsigned long value)
{
  printf("reset %s %s 0x%lX\n", reg, name, value);
}

static void entry(const char *table, const char *name, int shift, unsigned long mask)
{
  printf("entry %s %s %d %d\n", table, name, shift, mask_width(name, mask));
}

static void code(const char *table, unsigned long value, const char *text)
{
  printf("code %s %lu %s\n", table, value, text);
}

static void info_bit(unsigned long value, const char *text)
{
  int shift = 0;

  if (value == 0 || (value & (value - 1)) != 0) {
    fprintf(stderr, "MEM_PROTO %s: 0x%lX is not a single bit\n", text, value);
    failed = 1;
    return;
  }
  while (!((value >> shift) & 1u)) {
    shift++;
  }
  printf("infobit MEM_PROTO %d %s\n", shift, text);
}

static void constant(const char *name, unsigned long value)
{
  printf("const %s %lu\n", name, value);
}

static void global_registers(void)
{
  int h;

  addr("ID", PD_ID);
  addr("INSTANCE", PD_INSTANCE);
  addr("STATUS", PD_STATUS);
  addr("CTRL", PD_CTRL);
  addr("FM_IRQ_STATUS", PD_FM_IRQ_STATUS);
  addr("FM_IRQ_ENABLE", PD_FM_IRQ_ENABLE);
  addr("FM_IRQ_MASK", PD_FM_IRQ_MASK);
  addr("PERR_LOG", PD_PERR_LOG);
  addr("PORT_ERR", PD_PORT_ERR);
  addr("EPOCH_CNT0", PD_EPOCH_CNT0);
  addr("EPOCH_CNT1", PD_EPOCH_CNT1);
  addr("MAP_CMD", PD_MAP_CMD);
  addr("COMMIT", PD_COMMIT);
  addr("RCFG_STATUS", PD_RCFG_STATUS);
  addr("TBL_ADDR", PD_TBL_ADDR);
  addr("TBL_DATA0", PD_TBL_DATA0);
  addr("TBL_DATA1", PD_TBL_DATA1);
  addr("SF_CTRL", PD_SF_CTRL);
  addr("SF_STATUS", PD_SF_STATUS);
  for (h = 0; h < (int)PD_HOSTS; h++) {
    addr_1("SF_TO_CNT", h, PD_SF_TO_CNT(h));
  }

  reset("ID", "VALUE", PD_ID_VALUE);
  field("INSTANCE", "VALUE", PD_INSTANCE_ID_SHIFT, PD_INSTANCE_ID_MASK);

  field("STATUS", "INIT_DONE", PD_STATUS_INIT_DONE_SHIFT, PD_STATUS_INIT_DONE_MASK);
  field("STATUS", "COMMIT_BUSY", PD_STATUS_COMMIT_BUSY_SHIFT, PD_STATUS_COMMIT_BUSY_MASK);
  field("STATUS", "RCFG_BUSY", PD_STATUS_RCFG_BUSY_SHIFT, PD_STATUS_RCFG_BUSY_MASK);
  field("STATUS", "EPOCH", PD_STATUS_EPOCH_SHIFT, PD_STATUS_EPOCH_MASK);
  field("STATUS", "PORT_READY", PD_STATUS_PORT_READY_SHIFT, PD_STATUS_PORT_READY_MASK);
  field("STATUS", "PORT_IN_RESET", PD_STATUS_PORT_IN_RESET_SHIFT,
        PD_STATUS_PORT_IN_RESET_MASK);
  reset("STATUS", "PORT_IN_RESET", PD_STATUS_PORT_IN_RESET_RESET);

  field("CTRL", "CHAN_GRAN", PD_CTRL_CHAN_GRAN_SHIFT, PD_CTRL_CHAN_GRAN_MASK);

  /* the three interrupt registers share their bits */
  {
    static const char *const regs[] = {"FM_IRQ_STATUS", "FM_IRQ_ENABLE", "FM_IRQ_MASK"};
    int r;

    for (r = 0; r < 3; r++) {
      bit(regs[r], "PROTO_ERR", PD_FM_IRQ_PROTO_ERR);
      bit(regs[r], "COMMIT_DONE", PD_FM_IRQ_COMMIT_DONE);
      bit(regs[r], "INIT_DONE", PD_FM_IRQ_INIT_DONE);
      bit(regs[r], "PORT_READY", PD_FM_IRQ_PORT_READY);
      bit(regs[r], "SNP_TIMEOUT", PD_FM_IRQ_SNP_TIMEOUT);
      bit(regs[r], "SHARE_DONE", PD_FM_IRQ_SHARE_DONE);
      bit(regs[r], "RELEASE_DONE", PD_FM_IRQ_RELEASE_DONE);
      bit(regs[r], "UNSHARE_DONE", PD_FM_IRQ_UNSHARE_DONE);
      bit(regs[r], "ERRLOG", PD_FM_IRQ_ERRLOG);
      bit(regs[r], "DIRTY_ADD_DONE", PD_FM_IRQ_DIRTY_ADD_DONE);
    }
  }

  field("PERR_LOG", "VALID", PD_PERR_LOG_VALID_SHIFT, PD_PERR_LOG_VALID_MASK);
  field("PERR_LOG", "KIND", PD_PERR_LOG_KIND_SHIFT, PD_PERR_LOG_KIND_MASK);
  field("PERR_LOG", "HOST", PD_PERR_LOG_HOST_SHIFT, PD_PERR_LOG_HOST_MASK);
  field("PERR_LOG", "LOST", PD_PERR_LOG_LOST_SHIFT, PD_PERR_LOG_LOST_MASK);
  field("PERR_LOG", "TAG", PD_PERR_LOG_TAG_SHIFT, PD_PERR_LOG_TAG_MASK);

  field("PORT_ERR", "VALUE", PD_PORT_ERR_SHIFT, PD_PORT_ERR_MASK);
  field("EPOCH_CNT0", "VALUE", PD_EPOCH_CNT_SHIFT, PD_EPOCH_CNT_MASK);
  field("EPOCH_CNT1", "VALUE", PD_EPOCH_CNT_SHIFT, PD_EPOCH_CNT_MASK);

  field("MAP_CMD", "POOL_BLOCK", PD_MAP_CMD_POOL_BLOCK_SHIFT, PD_MAP_CMD_POOL_BLOCK_MASK);
  field("MAP_CMD", "HOST_BLOCK", PD_MAP_CMD_HOST_BLOCK_SHIFT, PD_MAP_CMD_HOST_BLOCK_MASK);
  field("MAP_CMD", "HOST", PD_MAP_CMD_HOST_SHIFT, PD_MAP_CMD_HOST_MASK);
  field("MAP_CMD", "OP", PD_MAP_CMD_OP_SHIFT, PD_MAP_CMD_OP_MASK);

  bit("COMMIT", "COMMIT", PD_COMMIT_COMMIT);
  bit("COMMIT", "DISCARD", PD_COMMIT_DISCARD);

  field("RCFG_STATUS", "QUEUED", PD_RCFG_STATUS_QUEUED_SHIFT, PD_RCFG_STATUS_QUEUED_MASK);
  field("RCFG_STATUS", "COMMIT_BUSY", PD_RCFG_STATUS_COMMIT_BUSY_SHIFT,
        PD_RCFG_STATUS_COMMIT_BUSY_MASK);
  field("RCFG_STATUS", "INIT_BUSY", PD_RCFG_STATUS_INIT_BUSY_SHIFT,
        PD_RCFG_STATUS_INIT_BUSY_MASK);
  reset("RCFG_STATUS", "INIT_BUSY", PD_RCFG_STATUS_INIT_BUSY_RESET);
  field("RCFG_STATUS", "LAST_ERR", PD_RCFG_STATUS_LAST_ERR_SHIFT, PD_RCFG_STATUS_LAST_ERR_MASK);
  field("RCFG_STATUS", "LAST_ERR_INDEX", PD_RCFG_STATUS_LAST_ERR_INDEX_SHIFT,
        PD_RCFG_STATUS_LAST_ERR_INDEX_MASK);

  field("TBL_ADDR", "INDEX", PD_TBL_ADDR_INDEX_SHIFT, PD_TBL_ADDR_INDEX_MASK);
  field("TBL_ADDR", "HOST", PD_TBL_ADDR_HOST_SHIFT, PD_TBL_ADDR_HOST_MASK);
  field("TBL_ADDR", "SEL", PD_TBL_ADDR_SEL_SHIFT, PD_TBL_ADDR_SEL_MASK);
  field("TBL_DATA1", "VALUE", 0, PD_TBL_DATA1_MASK);

  field("SF_CTRL", "TICK", PD_SF_CTRL_TICK_SHIFT, PD_SF_CTRL_TICK_MASK);
  reset("SF_CTRL", "TICK", PD_SF_CTRL_TICK_RESET);
  field("SF_STATUS", "VALUE", PD_SF_STATUS_INVAL_SHIFT, PD_SF_STATUS_INVAL_MASK);
  field("SF_TO_CNT", "VALUE", PD_SF_TO_CNT_SHIFT, PD_SF_TO_CNT_MASK);

  printf("region BG 0x%04X 0x%04X\n", PD_BG_REGION_BASE, PD_BG_REGION_SIZE);
  printf("region TEL 0x%04X 0x%04X\n", PD_TEL_REGION_BASE, PD_TEL_REGION_SIZE);
}

static void host_registers(void)
{
  int h;
  int d;

  for (h = 0; h < (int)PD_HOSTS; h++) {
    for (d = 0; d < (int)PD_DECS; d++) {
      addr_2("DEC_BASE", h, d, PD_DEC_BASE(h, d));
      addr_2("DEC_SIZE", h, d, PD_DEC_SIZE(h, d));
      addr_2("DEC_CTRL", h, d, PD_DEC_CTRL(h, d));
      addr_2("DEC_DPA_BASE", h, d, PD_DEC_DPA_BASE(h, d));
    }
  }

  /* the background requester has the QoS registers up to QOS_PARK */
  for (h = 0; h <= (int)PD_REQ_BG; h++) {
    addr_1("QOS_WEIGHT", h, PD_QOS_WEIGHT(h));
    addr_1("QOS_PEAK_INT", h, PD_QOS_PEAK_INT(h));
    addr_1("QOS_PEAK_TOL", h, PD_QOS_PEAK_TOL(h));
    addr_1("QOS_SUST_INT", h, PD_QOS_SUST_INT(h));
    addr_1("QOS_SUST_TOL", h, PD_QOS_SUST_TOL(h));
    addr_1("QOS_GUAR_INT", h, PD_QOS_GUAR_INT(h));
    addr_1("QOS_GUAR_LIM", h, PD_QOS_GUAR_LIM(h));
    addr_1("QOS_CAP", h, PD_QOS_CAP(h));
    addr_1("QOS_PARK", h, PD_QOS_PARK(h));
  }
  for (h = 0; h < (int)PD_HOSTS; h++) {
    addr_1("QOS_LOAD_THR", h, PD_QOS_LOAD_THR(h));
    addr_1("HOST_IRQ_STATUS", h, PD_HOST_IRQ_STATUS(h));
    addr_1("HOST_IRQ_ENABLE", h, PD_HOST_IRQ_ENABLE(h));
    addr_1("HOST_IRQ_MASK", h, PD_HOST_IRQ_MASK(h));
  }

  field("DEC_BASE", "VALUE", PD_DEC_BASE_SHIFT, PD_DEC_BASE_MASK);
  field("DEC_SIZE", "VALUE", PD_DEC_SIZE_SHIFT, PD_DEC_SIZE_MASK);
  field("DEC_CTRL", "EN", PD_DEC_CTRL_EN_SHIFT, PD_DEC_CTRL_EN_MASK);
  field("DEC_CTRL", "WAYS", PD_DEC_CTRL_WAYS_SHIFT, PD_DEC_CTRL_WAYS_MASK);
  field("DEC_CTRL", "GRAN", PD_DEC_CTRL_GRAN_SHIFT, PD_DEC_CTRL_GRAN_MASK);
  field("DEC_CTRL", "POS", PD_DEC_CTRL_POS_SHIFT, PD_DEC_CTRL_POS_MASK);
  field("DEC_DPA_BASE", "VALUE", PD_DEC_DPA_BASE_SHIFT, PD_DEC_DPA_BASE_MASK);

  field("QOS_WEIGHT", "VALUE", 0, PD_QOS_WEIGHT_MASK);
  reset("QOS_WEIGHT", "VALUE", PD_QOS_WEIGHT_RESET);
  field("QOS_PEAK_INT", "VALUE", 0, PD_QOS_INT_MASK);
  field("QOS_SUST_INT", "VALUE", 0, PD_QOS_INT_MASK);
  field("QOS_GUAR_INT", "VALUE", 0, PD_QOS_INT_MASK);
  field("QOS_PEAK_TOL", "VALUE", 0, PD_QOS_TOL_MASK);
  field("QOS_SUST_TOL", "VALUE", 0, PD_QOS_TOL_MASK);
  field("QOS_GUAR_LIM", "VALUE", 0, PD_QOS_TOL_MASK);
  field("QOS_CAP", "CH0", PD_QOS_CAP_CH0_SHIFT, PD_QOS_CAP_MASK);
  field("QOS_CAP", "CH1", PD_QOS_CAP_CH1_SHIFT, PD_QOS_CAP_MASK);
  reset("QOS_CAP", "CH0", PD_QOS_CAP_HOST_RESET);
  reset("QOS_CAP", "CH1", PD_QOS_CAP_HOST_RESET);
  field("QOS_PARK", "CH0", PD_QOS_PARK_CH0_SHIFT, PD_QOS_PARK_MASK);
  field("QOS_PARK", "CH1", PD_QOS_PARK_CH1_SHIFT, PD_QOS_PARK_MASK);
  reset("QOS_PARK", "CH0", PD_QOS_PARK_HOST_RESET);
  reset("QOS_PARK", "CH1", PD_QOS_PARK_HOST_RESET);
  field("QOS_LOAD_THR", "T1", PD_QOS_LOAD_THR_T1_SHIFT, PD_QOS_LOAD_THR_MASK);
  field("QOS_LOAD_THR", "T2", PD_QOS_LOAD_THR_T2_SHIFT, PD_QOS_LOAD_THR_MASK);
  field("QOS_LOAD_THR", "T3", PD_QOS_LOAD_THR_T3_SHIFT, PD_QOS_LOAD_THR_MASK);
  reset("QOS_LOAD_THR", "T1", PD_QOS_LOAD_THR_T1_RESET);
  reset("QOS_LOAD_THR", "T2", PD_QOS_LOAD_THR_T2_RESET);
  reset("QOS_LOAD_THR", "T3", PD_QOS_LOAD_THR_T3_RESET);
  printf("bgreset QOS_CAP %u\n", PD_QOS_CAP_BG_RESET);
  printf("bgreset QOS_PARK %u\n", PD_QOS_PARK_BG_RESET);

  bit("HOST_IRQ_STATUS", "ERRLOG", PD_HOST_IRQ_ERRLOG);
  bit("HOST_IRQ_ENABLE", "ERRLOG", PD_HOST_IRQ_ERRLOG);
  bit("HOST_IRQ_MASK", "ERRLOG", PD_HOST_IRQ_ERRLOG);
}

static void background_registers(void)
{
  static const char *const head[] = {"ERRLOG_HEAD", "FM_ERRLOG_HEAD"};
  static const char *const ctrl[] = {"ERRLOG_CTRL", "FM_ERRLOG_CTRL"};
  int h;
  int l;

  addr("SAN_STATUS", PD_SAN_STATUS);
  addr("SAN_SENT", PD_SAN_SENT);
  addr("SAN_ACKED", PD_SAN_ACKED);
  addr("SAN_ERR", PD_SAN_ERR);
  addr("SCRUB_CTRL", PD_SCRUB_CTRL);
  addr("SCRUB_POS", PD_SCRUB_POS);
  addr("SCRUB_STATUS", PD_SCRUB_STATUS);
  addr("SCRUB_READS", PD_SCRUB_READS);
  addr("SCRUB_CORR", PD_SCRUB_CORR);
  addr("SCRUB_UNCORR", PD_SCRUB_UNCORR);
  for (h = 0; h < (int)PD_HOSTS; h++) {
    addr_1("ERRLOG_HEAD", h, PD_ERRLOG_HEAD(PD_ERRLOG_BASE(h)));
    addr_1("ERRLOG_ADDR_LO", h, PD_ERRLOG_ADDR_LO(PD_ERRLOG_BASE(h)));
    addr_1("ERRLOG_ADDR_HI", h, PD_ERRLOG_ADDR_HI(PD_ERRLOG_BASE(h)));
    addr_1("ERRLOG_CTRL", h, PD_ERRLOG_CTRL(PD_ERRLOG_BASE(h)));
  }
  addr("FM_ERRLOG_HEAD", PD_ERRLOG_HEAD(PD_ERRLOG_FM_BASE));
  addr("FM_ERRLOG_ADDR_LO", PD_ERRLOG_ADDR_LO(PD_ERRLOG_FM_BASE));
  addr("FM_ERRLOG_ADDR_HI", PD_ERRLOG_ADDR_HI(PD_ERRLOG_FM_BASE));
  addr("FM_ERRLOG_CTRL", PD_ERRLOG_CTRL(PD_ERRLOG_FM_BASE));

  field("SAN_STATUS", "BUSY", PD_SAN_STATUS_BUSY_SHIFT, PD_SAN_STATUS_BUSY_MASK);
  field("SAN_STATUS", "BLOCK", PD_SAN_STATUS_BLOCK_SHIFT, PD_SAN_STATUS_BLOCK_MASK);
  field("SAN_SENT", "VALUE", 0, PD_SAN_COUNT_MASK);
  field("SAN_ACKED", "VALUE", 0, PD_SAN_COUNT_MASK);
  field("SAN_ERR", "COUNT", PD_SAN_ERR_COUNT_SHIFT, PD_SAN_ERR_COUNT_MASK);
  field("SAN_ERR", "BLOCK", PD_SAN_ERR_BLOCK_SHIFT, PD_SAN_ERR_BLOCK_MASK);

  bit("SCRUB_CTRL", "EN", PD_SCRUB_CTRL_EN);
  field("SCRUB_CTRL", "INTERVAL", PD_SCRUB_CTRL_INTERVAL_SHIFT, PD_SCRUB_CTRL_INTERVAL_MASK);
  reset("SCRUB_CTRL", "INTERVAL", PD_SCRUB_CTRL_INTERVAL_RESET);
  field("SCRUB_POS", "LINE", 0, PD_SCRUB_POS_LINE_MASK);
  field("SCRUB_POS", "BLOCK", PD_SCRUB_POS_BLOCK_SHIFT, PD_SCRUB_POS_BLOCK_MASK);
  bit("SCRUB_STATUS", "ACTIVE", PD_SCRUB_STATUS_ACTIVE);
  field("SCRUB_STATUS", "IN_FLIGHT", PD_SCRUB_STATUS_IN_FLIGHT_SHIFT,
        PD_SCRUB_STATUS_IN_FLIGHT_MASK);
  field("SCRUB_STATUS", "PASSES", PD_SCRUB_STATUS_PASSES_SHIFT, PD_SCRUB_STATUS_PASSES_MASK);

  for (l = 0; l < 2; l++) {
    bit(head[l], "VALID", PD_ERRLOG_HEAD_VALID);
    field(head[l], "KIND", PD_ERRLOG_HEAD_KIND_SHIFT, PD_ERRLOG_HEAD_KIND_MASK);
    field(head[l], "INFO", PD_ERRLOG_HEAD_INFO_SHIFT, PD_ERRLOG_HEAD_INFO_MASK);
    bit(head[l], "AVALID", PD_ERRLOG_HEAD_AVALID);
    field(head[l], "COUNT", PD_ERRLOG_HEAD_COUNT_SHIFT, PD_ERRLOG_HEAD_COUNT_MASK);
    field(head[l], "OVERFLOW", PD_ERRLOG_HEAD_OVERFLOW_SHIFT, PD_ERRLOG_HEAD_OVERFLOW_MASK);
    bit(ctrl[l], "POP", PD_ERRLOG_CTRL_POP);
    bit(ctrl[l], "CLEAR_OVF", PD_ERRLOG_CTRL_CLEAR_OVF);
  }
  field("ERRLOG_ADDR_HI", "VALUE", 0, PD_ERRLOG_ADDR_HI_MASK);
  field("FM_ERRLOG_ADDR_HI", "VALUE", 0, PD_FM_ERRLOG_ADDR_HI_MASK);
}

static void telemetry_registers(void)
{
  int h;
  int c;
  int i;

  addr("TEL_CMD", PD_TEL_CMD);
  addr("TEL_STATUS", PD_TEL_STATUS);
  addr("CM_THRESH", PD_CM_THRESH);
  addr("CM_DECAY_INT", PD_CM_DECAY_INT);
  addr("CM_QUERY", PD_CM_QUERY);
  addr("CM_EST", PD_CM_EST);
  for (h = 0; h < (int)PD_HOSTS; h++) {
    addr_1("RD_CNT", h, PD_TEL_RD_CNT(h));
    addr_1("WR_CNT", h, PD_TEL_WR_CNT(h));
    addr_1("PWR_CNT", h, PD_TEL_PWR_CNT(h));
    addr_1("ERR_CNT", h, PD_TEL_ERR_CNT(h));
    addr_1("POISON_CNT", h, PD_TEL_POISON_CNT(h));
    addr_1("RD_LINES", h, PD_TEL_RD_LINES(h));
    addr_1("PEAK_HELD", h, PD_TEL_PEAK_HELD(h));
    addr_1("SUST_HELD", h, PD_TEL_SUST_HELD(h));
    addr_1("LAT_SUM_LO", h, PD_TEL_LAT_SUM_LO(h));
    addr_1("LAT_SUM_HI", h, PD_TEL_LAT_SUM_HI(h));
    addr_1("LAT_MAX", h, PD_TEL_LAT_MAX(h));
  }
  for (c = 0; c < 2; c++) {
    for (i = 0; i < (int)PD_HOT_ENTRIES; i++) {
      addr_2("HOT_PAGE", c, i, PD_HOT_PAGE(c, i));
      addr_2("HOT_EST", c, i, PD_HOT_EST(c, i));
    }
  }

  bit("TEL_CMD", "SNAPSHOT", PD_TEL_CMD_SNAPSHOT);
  bit("TEL_CMD", "CM_CLEAR", PD_TEL_CMD_CM_CLEAR);
  bit("TEL_CMD", "CM_HALVE", PD_TEL_CMD_CM_HALVE);
  bit("TEL_STATUS", "CM_BUSY", PD_TEL_STATUS_CM_BUSY);
  field("CM_THRESH", "VALUE", 0, PD_CM_THRESH_MASK);
  field("CM_QUERY", "PAGE", 0, PD_CM_QUERY_PAGE_MASK);
  bit("CM_QUERY", "CHAN", PD_CM_QUERY_CHAN);
  field("CM_EST", "VALUE", 0, PD_CM_EST_MASK);
  field("LAT_SUM_HI", "VALUE", 0, PD_TEL_LAT_SUM_HI_MASK);
  field("LAT_MAX", "VALUE", 0, PD_TEL_LAT_MAX_MASK);
  field("HOT_PAGE", "VALUE", 0, PD_HOT_PAGE_PAGE_MASK);
  bit("HOT_PAGE", "VALID", PD_HOT_PAGE_VALID);
  field("HOT_EST", "VALUE", 0, PD_HOT_EST_MASK);
}

static void table_entries(void)
{
  int h;

  entry("forward", "POOL_BLOCK", PD_FWD_POOL_BLOCK_SHIFT, PD_FWD_POOL_BLOCK_MASK);
  entry("forward", "OMH", PD_FWD_OMH_SHIFT, PD_FWD_OMH_MASK);
  entry("forward", "SHARED", PD_FWD_SHARED_SHIFT, PD_FWD_SHARED_MASK);
  entry("forward", "VALID", PD_FWD_VALID_SHIFT, PD_FWD_VALID_MASK);
  entry("forward", "OWNER", PD_FWD_OWNER_SHIFT, PD_FWD_OWNER_MASK);
  entry("reverse", "STATE", PD_REV_STATE_SHIFT, PD_REV_STATE_MASK);
  entry("reverse", "OWNER", PD_REV_OWNER_SHIFT, PD_REV_OWNER_MASK);
  entry("reverse", "HVALID", PD_REV_HVALID_SHIFT, PD_REV_HVALID_MASK);
  for (h = 0; h < (int)PD_HOSTS; h++) {
    char name[16];

    snprintf(name, sizeof name, "HBLK[%d]", h);
    entry("reverse", name, PD_REV_HBLK_SHIFT(h), PD_REV_HBLK_MASK);
  }
}

/* each code with the words its row of the specification must hold */
static void codes(void)
{
  code("WAYS", PD_WAYS_1, "1");
  code("WAYS", PD_WAYS_2, "2");
  code("WAYS", PD_WAYS_4, "4");
  code("WAYS", PD_WAYS_8, "8");
  code("WAYS", PD_WAYS_3, "3");
  code("WAYS", PD_WAYS_6, "6");
  code("WAYS", PD_WAYS_12, "12");
  code("GRAN", PD_GRAN_256B, "256 B");
  code("GRAN", PD_GRAN_512B, "512 B");
  code("GRAN", PD_GRAN_1KB, "1 KB");
  code("GRAN", PD_GRAN_2KB, "2 KB");
  code("GRAN", PD_GRAN_4KB, "4 KB");
  code("GRAN", PD_GRAN_8KB, "8 KB");
  code("GRAN", PD_GRAN_16KB, "16 KB");

  code("STATE", PD_BLK_FREE, "free");
  code("STATE", PD_BLK_OWNED, "owned");
  code("STATE", PD_BLK_SHARED, "shared");
  code("STATE", PD_BLK_RELEASING, "releasing");
  code("STATE", PD_BLK_SANITIZING, "sanitizing");
  code("STATE", PD_BLK_DIRTY, "dirty");

  code("OP", PD_CMD_ADD_OWNED, "add owned block");
  code("OP", PD_CMD_ADD_SHARER, "add sharer");
  code("OP", PD_CMD_REMOVE_SHARER, "remove sharer");
  code("OP", PD_CMD_CLEAR_OMH, "clear owner-may-hold");
  code("OP", PD_CMD_RELEASE, "release");

  code("LAST_ERR", PD_ERR_NONE, "none");
  code("LAST_ERR", PD_ERR_INIT, "initialization sweep");
  code("LAST_ERR", PD_ERR_COMMIT, "commit in progress");
  code("LAST_ERR", PD_ERR_QUEUE_FULL, "queue full");
  code("LAST_ERR", PD_ERR_UNSUPPORTED, "unsupported command");
  code("LAST_ERR", PD_ERR_NOT_FREE, "not free or dirty");
  code("LAST_ERR", PD_ERR_MAPPED, "already mapped");
  code("LAST_ERR", PD_ERR_CONFLICT, "earlier queued command");
  code("LAST_ERR", PD_ERR_DEC_FIELD, "field out of range");
  code("LAST_ERR", PD_ERR_DEC_OVERLAP, "overlap");
  code("LAST_ERR", PD_ERR_DEC_BEYOND, "beyond the pool");
  code("LAST_ERR", PD_ERR_CHAN_GRAN, "channel granularity");
  code("LAST_ERR", PD_ERR_CAP_SUM, "cap sum");
  code("LAST_ERR", PD_ERR_PARK_SUM, "park quota sum");
  code("LAST_ERR", PD_ERR_WEIGHT, "weight of zero");
  code("LAST_ERR", PD_ERR_SHARE, "not owned or shared");

  code("KIND", PD_ERR_KIND_SCRUB_CORR, "SCRUB_CORR");
  code("KIND", PD_ERR_KIND_SCRUB_UNCORR, "SCRUB_UNCORR");
  code("KIND", PD_ERR_KIND_READ_POISON, "READ_POISON");
  code("KIND", PD_ERR_KIND_WRITE, "WRITE_ERR");
  code("KIND", PD_ERR_KIND_SNP_TIMEOUT, "SNP_TIMEOUT");
  code("KIND", PD_ERR_KIND_MEM_PROTO, "MEM_PROTO");

  code("PERR", PD_PERR_NO_HDR_CDT, "no request-header credit");
  code("PERR", PD_PERR_NO_WD_CDT, "no write-data credit");
  code("PERR", PD_PERR_BAD_OP, "reserved opcode");
  code("PERR", PD_PERR_SNP_RSP, "snoop response");
  code("PERR", PD_PERR_CDT_OVF, "above 255");

  info_bit(PD_MEM_PROTO_CHAN, "channel");
  info_bit(PD_MEM_PROTO_B, "B beat");
  info_bit(PD_MEM_PROTO_UNKNOWN_ID, "not outstanding");
  info_bit(PD_MEM_PROTO_RLAST_LOW, "axi_rlast");
}

static void constants(void)
{
  constant("HOSTS", PD_HOSTS);
  constant("DECS", PD_DECS);
  constant("MAP_CMDS", PD_MAP_CMDS);
  constant("BLOCKS", PD_BLOCKS);
  constant("CHAN_GRAN_MAX", PD_CTRL_CHAN_GRAN_MAX);
  constant("PERR_LOG_DEPTH", PD_PERR_LOG_DEPTH);
  constant("ERRLOG_DEPTH", PD_ERRLOG_DEPTH);
  constant("HOT_ENTRIES", PD_HOT_ENTRIES);
  constant("SAN_LINES", PD_SAN_LINES);
  constant("CAP_SUM_MAX", PD_QOS_CAP_SUM_MAX);
  constant("PARK_SUM_MAX", PD_QOS_PARK_SUM_MAX);
  constant("BG_RESET_BOUND_CYCLES", PD_BG_RESET_BOUND_CYCLES);
  constant("REQ_BG", PD_REQ_BG);
  constant("TBL_SEL_FORWARD", PD_TBL_SEL_FORWARD);
  constant("TBL_SEL_REVERSE", PD_TBL_SEL_REVERSE);
}

int main(void)
{
  global_registers();
  host_registers();
  background_registers();
  telemetry_registers();
  table_entries();
  codes();
  constants();

  if (PD_MAP_CMD_WORD(PD_CMD_RELEASE, 3u, 0x7FFu, 0x7FFu) !=
      ((PD_CMD_RELEASE << PD_MAP_CMD_OP_SHIFT) | (3u << PD_MAP_CMD_HOST_SHIFT) |
       (0x7FFu << PD_MAP_CMD_HOST_BLOCK_SHIFT) | 0x7FFu)) {
    fprintf(stderr, "PD_MAP_CMD_WORD does not place its fields at their shifts\n");
    failed = 1;
  }
  return failed ? EXIT_FAILURE : EXIT_SUCCESS;
}
