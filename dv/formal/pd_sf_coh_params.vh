// two hosts, two sets of 5-bit lines, four tracker entries and four park slots, so evictions,
// writes and sweeps of one set meet within a few requests
// shared constants: no module uses all of them
/* verilator lint_off UNUSEDPARAM */

// hosts, requesters, channels
localparam PD_HOSTS = 2;
localparam PD_HOST_W = 1;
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
localparam PD_CLINE_W = 5;
localparam PD_AXI_ADDR_W = 40;
localparam PD_BLOCK_OFF_W = 27;
localparam PD_BLOCKS = 2048;
localparam PD_BLK_W = 2;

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
localparam PD_TRK_DEPTH = 256;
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
localparam PD_QBUF_DEPTH = 128;
localparam PD_QBUF_W = 7;
localparam PD_QBUF_BG_DEPTH = 32;
localparam PD_CAP_W = 9;
localparam PD_CAP_TOTAL = 256;
localparam PD_PARK_DEPTH = 64;
localparam PD_PARK_W = 6;
localparam PD_HAZ_LINES = 1024;
localparam PD_HAZ_W = 1;
localparam PD_STOP_SLACK = 4;

// memory side
localparam PD_AXI_ID_W = 8;
localparam PD_RD_IDS = 256;
localparam PD_WR_IDS = 256;

// map tables
localparam PD_FWD_W = 16;
localparam PD_REV_W = 53;
localparam PD_MAP_CMDS = 8;

// snoop filter, per lane half
localparam PD_SF_SETS = 2;
localparam PD_SF_SET_W = 1;
localparam PD_SF_WAYS = 8;
localparam PD_SF_WAY_W = 3;
localparam PD_SF_TAG_W = PD_CLINE_W - PD_SF_SET_W;
localparam PD_SF_PLRU_W = PD_SF_WAYS - 1;
localparam PD_SF_WAY_BITS = PD_SF_TAG_W + PD_HOSTS;
localparam PD_SF_ROW_W = PD_SF_WAYS * PD_SF_WAY_BITS + PD_SF_PLRU_W;
localparam PD_SF_PARK_DEPTH = 4;
localparam PD_SF_PARK_W = 2;

// invalidation tracker, shared by both lanes; the snoop id is the entry index
localparam PD_TRK_ENTRIES = 4;
localparam PD_TRK_ENTRY_W = 2;
localparam PD_TRK_ID_W = 2;
localparam PD_SF_XLT_PIPES = 2;
localparam PD_SF_TICK_W = 2;
localparam PD_SF_TO_TICKS = 3;
// cycles a filter walk step waits for the read port before it takes it
localparam PD_SF_WALK_WAIT_W = 2;
localparam PD_SF_WALK_WAIT = 3;

// background unit: scrub slots per channel, error log depth
localparam PD_SCRUB_SLOTS = 8;
localparam PD_SCRUB_SLOT_W = 3;
localparam PD_SCRUB_INTERVAL_RST = 64;
localparam PD_ERRLOG_DEPTH = 8;
localparam PD_ERRLOG_CAPQ_DEPTH = 4;
/* verilator lint_on UNUSEDPARAM */
