// port encodings
localparam bit [1:0] OP_RD = 2'd0;
localparam bit [1:0] OP_WR = 2'd1;
localparam bit [1:0] OP_PWR = 2'd2;
localparam bit [1:0] OP_RSVD = 2'd3;

localparam bit [1:0] ST_OK = 2'd0;
localparam bit [1:0] ST_ACC_ERR = 2'd1;
localparam bit [1:0] ST_PROTO_ERR = 2'd2;

localparam int HOSTS = 4;
localparam int CHANS = 2;
localparam int REQ_CDT_TOTAL = 32;
localparam int WD_CDT_TOTAL = 128;
localparam int SRSP_CDT_TOTAL = 64;
localparam int OUT_CDT_MAX = 255;
localparam int INIT_SWEEP_CYCLES = 2048;

// register map
localparam bit [15:0] R_ID = 16'h0000;
localparam bit [15:0] R_INSTANCE = 16'h0004;
localparam bit [15:0] R_STATUS = 16'h0008;
localparam bit [15:0] R_CTRL = 16'h000C;
localparam bit [15:0] R_FM_IRQ_STATUS = 16'h0010;
localparam bit [15:0] R_FM_IRQ_ENABLE = 16'h0014;
localparam bit [15:0] R_FM_IRQ_MASK = 16'h0018;
localparam bit [15:0] R_PERR_LOG = 16'h001C;
localparam bit [15:0] R_PORT_ERR = 16'h0020;
localparam bit [15:0] R_EPOCH_CNT0 = 16'h0024;
localparam bit [15:0] R_EPOCH_CNT1 = 16'h0028;
localparam bit [15:0] R_MAP_CMD = 16'h0100;
localparam bit [15:0] R_COMMIT = 16'h0104;
localparam bit [15:0] R_RCFG_STATUS = 16'h0108;
localparam bit [15:0] R_TBL_ADDR = 16'h0110;
localparam bit [15:0] R_TBL_DATA0 = 16'h0114;
localparam bit [15:0] R_TBL_DATA1 = 16'h0118;
localparam bit [15:0] R_SF_CTRL = 16'h0200;
localparam bit [15:0] R_SF_STATUS = 16'h0204;
localparam bit [15:0] R_SF_TO_CNT = 16'h0210;
localparam bit [15:0] R_SAN_STATUS = 16'h0300;
localparam bit [15:0] R_SAN_SENT = 16'h0304;
localparam bit [15:0] R_SAN_ACKED = 16'h0308;
localparam bit [15:0] R_SAN_ERR = 16'h030C;
localparam bit [15:0] R_SCRUB_CTRL = 16'h0320;
localparam bit [15:0] R_SCRUB_POS = 16'h0324;
localparam bit [15:0] R_SCRUB_STATUS = 16'h0328;
localparam bit [15:0] R_SCRUB_READS = 16'h032C;
localparam bit [15:0] R_SCRUB_CORR = 16'h0330;
localparam bit [15:0] R_SCRUB_UNCORR = 16'h0334;
localparam bit [15:0] R_ERRLOG_HOST = 16'h0340;
localparam bit [15:0] R_ERRLOG_FM = 16'h0380;
localparam bit [15:0] R_HOST_BASE = 16'h1000;
localparam bit [15:0] R_BG_BASE = 16'h1400;

localparam bit [15:0] O_DEC_BASE = 16'h00;
localparam bit [15:0] O_DEC_SIZE = 16'h04;
localparam bit [15:0] O_DEC_CTRL = 16'h08;
localparam bit [15:0] O_DEC_DPA = 16'h0C;
// reset cap, park quota and load thresholds of a host
localparam int QOS_CAP_RESET = 48;
localparam int QOS_PARK_RESET = 14;
localparam bit [31:0] QOS_LOAD_THR_RESET = {3'h0, 9'd72, 1'b0, 9'd48, 1'b0, 9'd24};
localparam bit [15:0] O_QOS_WEIGHT = 16'h80;
localparam bit [15:0] O_QOS_PEAK_INT = 16'h84;
localparam bit [15:0] O_QOS_PEAK_TOL = 16'h88;
localparam bit [15:0] O_QOS_SUST_INT = 16'h8C;
localparam bit [15:0] O_QOS_SUST_TOL = 16'h90;
localparam bit [15:0] O_QOS_GUAR_INT = 16'h94;
localparam bit [15:0] O_QOS_GUAR_LIM = 16'h98;
localparam bit [15:0] O_QOS_CAP = 16'h9C;
localparam bit [15:0] O_QOS_PARK = 16'hA0;
localparam bit [15:0] O_QOS_LOAD_THR = 16'hA4;
localparam bit [15:0] O_HOST_IRQ_STATUS = 16'hC0;
localparam bit [15:0] O_HOST_IRQ_ENABLE = 16'hC4;
localparam bit [15:0] O_HOST_IRQ_MASK = 16'hC8;

// fabric-manager interrupt sources
localparam int FM_PROTO_ERR = 0;
localparam int FM_COMMIT_DONE = 1;
localparam int FM_INIT_DONE = 2;
localparam int FM_PORT_READY = 3;
localparam int FM_SNP_TIMEOUT = 4;
localparam int FM_SHARE_DONE = 5;
localparam int FM_RELEASE_DONE = 6;
localparam int FM_UNSHARE_DONE = 7;
localparam int FM_ERRLOG = 8;
localparam int FM_DIRTY_ADD_DONE = 9;

// STATUS fields
localparam int ST_COMMIT_BUSY = 1;
localparam int ST_RCFG_BUSY = 2;

// map command opcodes
localparam bit [2:0] MAP_ADD_OWNED = 3'd1;
localparam bit [2:0] MAP_ADD_SHARER = 3'd2;
localparam bit [2:0] MAP_REMOVE_SHARER = 3'd3;
localparam bit [2:0] MAP_CLEAR_OMH = 3'd4;
localparam bit [2:0] MAP_RELEASE = 3'd5;

// error logs: kinds, depth, and the log index of the fabric manager
localparam int EK_SCRUB_CORR = 1;
localparam int EK_SCRUB_UNCORR = 2;
localparam int EK_READ_POISON = 3;
localparam int EK_WRITE_ERR = 4;
localparam int EK_SNP_TIMEOUT = 5;
localparam int ERRLOG_DEPTH = PD_ERRLOG_DEPTH;
localparam int LOG_FM = 4;
localparam int SCRUB_SLOTS = PD_SCRUB_SLOTS;

// pool blocks the tables hold, onto which a reduced build aliases higher block numbers
localparam int POOL_BLOCKS = PD_BLOCKS;

// sanitize
localparam int BLOCK_LINES = 1 << 21;
localparam int ZERO_WORDS = BLOCK_LINES / 64;

// snoop filter organization, used to aim tests at one set
localparam int SF_WAYS = PD_SF_WAYS;
localparam int SF_SETS = PD_SF_SETS;
localparam int SF_SET_W = PD_SF_SET_W;
localparam int SF_TRK_ENTRIES = PD_TRK_ENTRIES;
localparam int SF_TICK_RESET = 16'h1000;

// refusal codes
localparam int E_INIT = 1;
localparam int E_COMMIT = 2;
localparam int E_QFULL = 3;
localparam int E_UNSUP = 4;
localparam int E_BLK_STATE = 5;
localparam int E_HBLK_MAPPED = 6;
localparam int E_QCONFLICT = 7;
localparam int E_DEC_FIELD = 8;
localparam int E_DEC_OVERLAP = 9;
localparam int E_DEC_RANGE = 10;
localparam int E_CHAN_GRAN = 11;
localparam int E_CAP_SUM = 12;
localparam int E_PARK_SUM = 13;
localparam int E_WEIGHT = 14;
localparam int E_SHARE = 15;
localparam int E_REMOVE = 15;
localparam int E_RELEASE = 15;

// block states
localparam bit [2:0] BLK_FREE = 3'd0;
localparam bit [2:0] BLK_OWNED = 3'd1;
localparam bit [2:0] BLK_SHARED = 3'd2;
localparam bit [2:0] BLK_RELEASING = 3'd3;
localparam bit [2:0] BLK_SANITIZING = 3'd4;
localparam bit [2:0] BLK_DIRTY = 3'd5;

class pd_log;
  static int unsigned passed;
  static int unsigned failed;
  static int unsigned printed;
  static longint cycle;
  static bit expecting;
  static int unsigned caught;

  static function void ok(int unsigned n = 1);
    passed += n;
  endfunction

  static function void err(string msg);
    if (expecting) begin
      caught++;
      $display("expected error at cycle %0d: %s", cycle, msg);
      return;
    end
    failed++;
    if (printed < 60) begin
      printed++;
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endfunction

  static function void check(bit cond, string msg);
    if (cond) passed++;
    else err(msg);
  endfunction

  static function void check_caught(int unsigned n, string what);
    bit was = expecting;
    expecting = 0;
    if (caught >= n) passed++;
    else err($sformatf("testbench missed %s (%0d of %0d errors seen)", what, caught, n));
    caught = 0;
    expecting = was;
  endfunction

  static function void note(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction
endclass

// xorshift generator, one per component so each stream is reproducible
class pd_rand;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h1;
    void'(next());
  endfunction

  function bit [63:0] next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned below(int unsigned n);
    bit [63:0] r;
    if (n == 0) return 0;
    r = next();
    return int'(r[62:0] % 63'(n));
  endfunction

  function int range(int lo, int hi);
    return lo + int'(below(hi - lo + 1));
  endfunction

  function bit chance(int unsigned permille);
    return below(1000) < permille;
  endfunction

  function bit [511:0] line();
    bit [511:0] v;
    for (int i = 0; i < 8; i++) v[64*i+:64] = next();
    return v;
  endfunction
endclass

function automatic bit [63:0] mix64(bit [63:0] x);
  x = x + 64'h9E37_79B9_7F4A_7C15;
  x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
  x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
  return x ^ (x >> 31);
endfunction

// contents of a memory line never written
function automatic bit [511:0] line_hash(bit [34:0] key);
  bit [511:0] v;
  bit [63:0] s;
  s = {29'h0A11_0CE5, key};
  for (int i = 0; i < 8; i++) begin
    s = mix64(s + 64'(i));
    v[64*i+:64] = s;
  end
  return v;
endfunction

function automatic bit [511:0] merge_line(bit [511:0] old, bit [511:0] data, bit [63:0] mask);
  bit [511:0] v = old;
  for (int i = 0; i < 64; i++) if (mask[i]) v[8*i+:8] = data[8*i+:8];
  return v;
endfunction

function automatic bit [511:0] strobe_bits(bit [63:0] mask);
  bit [511:0] v;
  for (int i = 0; i < 64; i++) v[8*i+:8] = {8{mask[i]}};
  return v;
endfunction

// one host request and what the model expects of it
class pd_txn;
  int host;
  bit [15:0] tag;
  bit [1:0] op;
  bit [51:0] addr;
  bit [511:0] data;
  bit [63:0] mask;

  // injected faults
  bit no_hdr_cdt;
  bit no_wd_cdt;
  bit [1:0] inj_bresp;
  bit [1:0] inj_rresp;

  // expectation
  bit exp_dc;
  bit [1:0] exp_status;
  bit [511:0] exp_data;
  bit exp_poison;
  bit [511:0] stale_data;
  int stale_writer = -1;
  bit axi_exp;
  bit axi_optional;
  bit axi_seen;
  bit resp_seen;

  // sent while a release or remove sharer of its block took effect, so it may be refused
  bit either;
  bit refused;
  int chan;
  bit [39:0] axi_addr;
  bit [34:0] key;
  bit [63:0] exp_strb;
  bit [511:0] exp_wdata;
  bit [10:0] pool_block;

  // place in the outstanding count bounds of the load indicator
  bit in_lower;
  bit in_upper;

  // shared lines: versions of the line, host cache rule
  bit shared;
  bit cacheable;
  bit snooped;
  bit held_at_send;
  longint seq;
  int ver_send = -1;
  int ver = -1;
  int ver_pre = -1;
  longint w_cycle = -1;
  longint axi_cycle = -1;
  longint b_cycle = -1;
  pd_txn prior_w[$];
  pd_txn later_w[$];

  // timing
  longint send_cycle;
  longint ar_cycle;
  longint r_cycle;
  longint done_cycle = -1;
  bit measured;
endclass
