// shared encodings and descriptor fields; included inside module bodies
// shared constants: no module uses all of them
/* verilator lint_off UNUSEDPARAM */

// host opcodes
localparam [1:0] PD_OP_RD = 2'd0;
localparam [1:0] PD_OP_WR = 2'd1;
localparam [1:0] PD_OP_PWR = 2'd2;
localparam [1:0] PD_OP_RSVD = 2'd3;

// lane opcodes
localparam [2:0] PD_LOP_RD = 3'd0;
localparam [2:0] PD_LOP_WR = 3'd1;
localparam [2:0] PD_LOP_PWR = 3'd2;
localparam [2:0] PD_LOP_SCRUB_RD = 3'd4;
localparam [2:0] PD_LOP_SAN_WR = 3'd5;
localparam [2:0] PD_LOP_SCRUB_WB = 3'd6;

// completion status
localparam [1:0] PD_ST_OK = 2'd0;
localparam [1:0] PD_ST_ACC_ERR = 2'd1;
localparam [1:0] PD_ST_PROTO_ERR = 2'd2;

// decoder ways codes
localparam [2:0] PD_WAYS_1 = 3'd0;
localparam [2:0] PD_WAYS_2 = 3'd1;
localparam [2:0] PD_WAYS_4 = 3'd2;
localparam [2:0] PD_WAYS_8 = 3'd3;
localparam [2:0] PD_WAYS_3 = 3'd4;
localparam [2:0] PD_WAYS_6 = 3'd5;
localparam [2:0] PD_WAYS_12 = 3'd6;

// active decoder setting, one per decoder, written at commit
localparam PD_DCFG_EN = 0;
localparam PD_DCFG_WAYS_LSB = 1;
localparam PD_DCFG_GRAN_LSB = 4;
localparam PD_DCFG_POS_LSB = 7;
localparam PD_DCFG_BASE_LSB = 11;
// a limit of zero stands for 2^24: the decoder ends at the top of the host space
localparam PD_DCFG_LIMIT_LSB = 35;
localparam PD_DCFG_DBASE_LSB = 59;
localparam PD_DCFG_DLIMIT_LSB = 69;
localparam PD_DCFG_W = 80;

// forward map entry
localparam PD_FWD_BLK_LSB = 0;
localparam PD_FWD_OMH = 11;
localparam PD_FWD_SHARED = 12;
localparam PD_FWD_VALID = 13;
localparam PD_FWD_OWNER_LSB = 14;

// reverse ownership table entry
localparam PD_REV_STATE_LSB = 0;
localparam PD_REV_OWNER_LSB = 3;
localparam PD_REV_HVALID_LSB = 5;
localparam PD_REV_HBLK_LSB = 9;

// block states
localparam [2:0] PD_BLK_FREE = 3'd0;
localparam [2:0] PD_BLK_OWNED = 3'd1;
localparam [2:0] PD_BLK_SHARED = 3'd2;
localparam [2:0] PD_BLK_RELEASING = 3'd3;
localparam [2:0] PD_BLK_SANITIZING = 3'd4;
localparam [2:0] PD_BLK_DIRTY = 3'd5;

// map commands
localparam [2:0] PD_CMD_ADD_OWNED = 3'd1;
localparam [2:0] PD_CMD_ADD_SHARER = 3'd2;
localparam [2:0] PD_CMD_REMOVE_SHARER = 3'd3;
localparam [2:0] PD_CMD_CLEAR_OMH = 3'd4;
localparam [2:0] PD_CMD_RELEASE = 3'd5;

// lane descriptor
localparam PD_LD_RID_LSB = 0;
localparam PD_LD_IDX_LSB = 0;
localparam PD_LD_SRC_LSB = 8;
localparam PD_LD_OP_LSB = 11;
localparam PD_LD_CLINE_LSB = 14;
localparam PD_LD_SLOT_LSB = 45;
localparam PD_LD_SHARED = 54;
localparam PD_LD_OMH = 55;
localparam PD_LD_HBLK_LSB = 56;
localparam PD_LD_EPOCH = 67;
localparam PD_LD_OWNER_LSB = 68;
localparam PD_LD_W = 70;

// request index bit set by scrub reads and write-backs
localparam PD_IDX_SCRUB = 7;

// protocol error kinds
localparam [2:0] PD_PERR_NO_HDR_CDT = 3'd1;
localparam [2:0] PD_PERR_NO_WD_CDT = 3'd2;
localparam [2:0] PD_PERR_BAD_OP = 3'd3;
localparam [2:0] PD_PERR_SNP_RSP = 3'd4;
localparam [2:0] PD_PERR_CDT_OVF = 3'd5;

// error log kinds
localparam [2:0] PD_ERR_SCRUB_CORR = 3'd1;
localparam [2:0] PD_ERR_SCRUB_UNCORR = 3'd2;
localparam [2:0] PD_ERR_READ_POISON = 3'd3;
localparam [2:0] PD_ERR_WRITE = 3'd4;
localparam [2:0] PD_ERR_SNP_TIMEOUT = 3'd5;
localparam [2:0] PD_ERR_MEM_PROTO = 3'd6;

// snoop-filter walk kinds
localparam PD_SF_WALK_W = 2;
localparam [PD_SF_WALK_W-1:0] PD_SF_WALK_BLOCK = 2'd0;
localparam [PD_SF_WALK_W-1:0] PD_SF_WALK_HOST = 2'd1;
localparam [PD_SF_WALK_W-1:0] PD_SF_WALK_CLEAR = 2'd2;
/* verilator lint_on UNUSEDPARAM */
