// release sizes; included inside module bodies
// shared constants: no module uses all of them
/* verilator lint_off UNUSEDPARAM */

// PD_REDUCED gives the smaller tables of the units laid out at reduced size;
// PD_REDUCED_TRK alone shrinks only the tag trackers, PD_REDUCED_IDS only the
// axi id spaces
// indexes keep their release widths, and a smaller table takes the low
// *_ADDR_W or PD_TRK_ENTRY_W bits of its index
`ifdef PD_REDUCED
`ifndef PD_REDUCED_TRK
`define PD_REDUCED_TRK
`endif
`endif

// hosts, requesters, channels
localparam PD_HOSTS = 4;
localparam PD_HOST_W = 2;
localparam PD_REQS = 5;
localparam PD_SRC_W = 3;
localparam PD_SRC_BG = 3'd4;
localparam PD_CHANS = 2;

// line and data
localparam PD_LINE_OFF_W = 6;
localparam PD_DATA_W = 512;
localparam PD_MASK_W = 64;

// addresses
localparam PD_HPA_W = 52;
localparam PD_HLINE_W = 46;
localparam PD_DPA_W = 38;
localparam PD_PLINE_W = 32;
localparam PD_CLINE_W = 31;
localparam PD_AXI_ADDR_W = 40;
localparam PD_BLOCK_OFF_W = 27;
`ifdef PD_REDUCED
localparam PD_BLOCKS = 512;
`else
localparam PD_BLOCKS = 2048;
`endif
localparam PD_BLK_W = 11;

// host port
localparam PD_TAG_W = 16;
localparam PD_OP_W = 2;
localparam PD_STATUS_W = 2;
localparam PD_LOAD_W = 2;
localparam PD_CDT_W = 2;
localparam PD_SNP_ID_W = 6;
localparam PD_OUT_CDT_MAX = 255;
localparam PD_OUT_CDT_W = 8;

// ingress
`ifdef PD_REDUCED_TRK
localparam PD_TRK_DEPTH = 64;
localparam PD_TRK_ADDR_W = 6;
`else
localparam PD_TRK_DEPTH = 256;
localparam PD_TRK_ADDR_W = 8;
`endif
localparam PD_TRK_W = 8;
localparam PD_IQ_DEPTH = 32;
localparam PD_IQ_W = 5;
localparam PD_SLOTS = 128;
localparam PD_SLOT_W = 7;
localparam PD_WSLOT_W = 9;
localparam PD_SNP_RSP_CDT = 64;

// request id: source and index
localparam PD_RID_W = 11;

// decoders
localparam PD_DECS = 4;
localparam PD_WAYS_CODE_W = 3;
localparam PD_GRAN_W = 3;
localparam PD_POS_W = 4;
localparam PD_HPA_UNIT_W = 24;
localparam PD_DPA_UNIT_W = 10;
localparam PD_DEC_LAT = 5;

// arbitration and lanes
`ifdef PD_REDUCED
localparam PD_QBUF_DEPTH = 64;
localparam PD_QBUF_W = 6;
localparam PD_QBUF_BG_DEPTH = 8;
`else
localparam PD_QBUF_DEPTH = 128;
localparam PD_QBUF_W = 7;
localparam PD_QBUF_BG_DEPTH = 32;
`endif
localparam PD_CAP_W = 9;
localparam PD_CAP_TOTAL = 256;
localparam PD_PARK_DEPTH = 64;
localparam PD_PARK_W = 6;
localparam PD_HAZ_LINES = 1024;
localparam PD_HAZ_W = 10;
localparam PD_STOP_SLACK = 4;

// memory side
localparam PD_AXI_ID_W = 8;
`ifdef PD_REDUCED_IDS
localparam PD_RD_IDS = 64;
localparam PD_RD_ID_ADDR_W = 6;
localparam PD_WR_IDS = 64;
localparam PD_WR_ID_ADDR_W = 6;
`else
localparam PD_RD_IDS = 256;
localparam PD_RD_ID_ADDR_W = 8;
localparam PD_WR_IDS = 256;
localparam PD_WR_ID_ADDR_W = 8;
`endif

// axi and apb fields
localparam PD_AXI_LEN_W = 8;
localparam PD_AXI_SIZE_W = 3;
localparam PD_AXI_BURST_W = 2;
localparam PD_AXI_CACHE_W = 4;
localparam PD_AXI_PROT_W = 3;
localparam PD_AXI_RESP_W = 2;
localparam PD_AXI_USER_W = 1;
localparam PD_APB_ADDR_W = 16;
localparam PD_APB_PROT_W = 3;
localparam PD_INSTANCE_W = 2;

// map tables
localparam PD_FWD_W = 16;
localparam PD_REV_W = 53;
localparam PD_MAP_CMDS = 8;

// widths at unit ports: register side, settings, counts and codes
localparam PD_APB_DATA_W = 32;
localparam PD_APB_STRB_W = PD_APB_DATA_W / 8;
localparam PD_CHAN_GRAN_W = 3;
localparam PD_WAYS_K_W = 2;
localparam PD_WAYS_LO_W = 3;
localparam PD_MOD3_W = 2;
localparam PD_CHAN_CNT_W = 2;
localparam PD_SLOT_FREES = 3;
localparam PD_PERR_KIND_W = 3;
localparam PD_BLK_STATE_W = 3;
localparam PD_CMD_W = 3;
localparam PD_CMD_IDX_W = 3;
localparam PD_CMD_CNT_W = PD_CMD_IDX_W + 1;
localparam PD_JOB_STEPS = 5;
localparam PD_RC_KIND_W = 2;
localparam PD_RC_CODE_W = 4;
localparam PD_RC_INDEX_W = 4;
localparam PD_EPOCH_CNT_W = 16;
localparam PD_QOS_WEIGHT_W = 8;
localparam PD_QOS_INT_W = 16;
localparam PD_QOS_TOL_W = 24;
localparam PD_QOS_PARK_CNT_W = PD_PARK_W + 1;
localparam PD_QOS_HELD_W = 2;
localparam PD_LOAD_THRS = 3;
localparam PD_BG_ADDR_W = 8;
localparam PD_SAN_ERR_W = 16;
localparam PD_SCRUB_INT_W = 16;
localparam PD_SCRUB_PASS_W = 16;
localparam PD_SCRUB_CNT_W = 32;
localparam PD_TEL_REG_ADDR_W = 10;
localparam PD_TEL_TIME_W = 24;
localparam PD_TEL_SNAP_WORDS = 11;
localparam PD_TEL_HOT = 4;
localparam PD_TEL_PAGE_W = PD_CLINE_W - 6;

// snoop filter, per lane half
`ifdef PD_REDUCED
localparam PD_SF_SETS = 256;
localparam PD_SF_SET_W = 8;
`else
localparam PD_SF_SETS = 1024;
localparam PD_SF_SET_W = 10;
`endif
localparam PD_SF_WAYS = 8;
localparam PD_SF_WAY_W = 3;
localparam PD_SF_TAG_W = PD_CLINE_W - PD_SF_SET_W;
localparam PD_SF_PLRU_W = PD_SF_WAYS - 1;
localparam PD_SF_WAY_BITS = PD_SF_TAG_W + PD_HOSTS;
localparam PD_SF_ROW_W = PD_SF_WAYS * PD_SF_WAY_BITS + PD_SF_PLRU_W;
localparam PD_SF_PARK_DEPTH = 64;
localparam PD_SF_PARK_W = 6;

// invalidation tracker, shared by both lanes; the snoop id is the entry index
`ifdef PD_REDUCED
localparam PD_TRK_ENTRIES = 8;
localparam PD_TRK_ENTRY_W = 3;
`else
localparam PD_TRK_ENTRIES = 64;
localparam PD_TRK_ENTRY_W = 6;
`endif
localparam PD_TRK_ID_W = 6;
// snoop translation pipes, each with its own reverse-table copy and pd_dec_rev
localparam PD_SF_XLT_PIPES = 2;
localparam PD_SF_TICK_W = 16;
localparam PD_SF_TO_TICKS = 3;
// cycles a filter walk step waits for the read port before it takes it
localparam PD_SF_WALK_WAIT_W = 4;
localparam PD_SF_WALK_WAIT = 15;

// background unit: scrub slots per channel, error log depth
localparam PD_SCRUB_INTERVAL_RST = 64;
`ifdef PD_REDUCED
localparam PD_SCRUB_SLOTS = 4;
localparam PD_SCRUB_SLOT_W = 2;
localparam PD_ERRLOG_DEPTH = 4;
localparam PD_ERRLOG_CAPQ_DEPTH = 2;
`else
localparam PD_SCRUB_SLOTS = 8;
localparam PD_SCRUB_SLOT_W = 3;
localparam PD_ERRLOG_DEPTH = 8;
localparam PD_ERRLOG_CAPQ_DEPTH = 4;
`endif

// telemetry sketch per channel: rows, counters per RAM word, words per row
`ifdef PD_REDUCED
localparam PD_TEL_ROWS = 2;
localparam PD_TEL_LANES = 2;
localparam PD_TEL_LANE_W = 1;
`else
localparam PD_TEL_ROWS = 4;
localparam PD_TEL_LANES = 8;
localparam PD_TEL_LANE_W = 3;
`endif
localparam PD_TEL_WORDS = 128;
localparam PD_TEL_ADDR_W = 7;
localparam PD_TEL_IDX_W = PD_TEL_LANE_W + PD_TEL_ADDR_W;
localparam PD_TEL_CNT_W = 16;
// widths at the register-file ports
localparam PD_QOS_REG_W = 4;
localparam PD_QOS_DATA_W = 29;
/* verilator lint_on UNUSEDPARAM */
