// Stands in for pd_bg_log in the unit bench. It reads the reverse port at
// random and checks the entries it gets, and answers register accesses after a
// random delay with data the bench predicts.
module pd_bg_log (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [ 2:0] csr_chan_gran,
    input  logic [ 1:0] mem_r_vld,
    input  logic [21:0] mem_r_rid,
    input  logic [61:0] mem_r_line,
    input  logic [ 1:0] mem_r_poison,
    input  logic [ 1:0] mem_r_corr,
    input  logic [ 1:0] mem_r_drop,
    input  logic [ 1:0] mem_r_drop_id,
    input  logic [ 1:0] mem_r_drop_last,
    input  logic [ 1:0] mem_b_vld,
    input  logic [21:0] mem_b_rid,
    input  logic [61:0] mem_b_line,
    input  logic [ 1:0] mem_b_err,
    input  logic [ 1:0] mem_b_drop,
    input  logic        sf_to_vld,
    input  logic [ 3:0] sf_to_hosts,
    output logic        log_rev_req,
    output logic [10:0] log_rev_addr,
    input  logic        log_rev_gnt,
    input  logic [52:0] map_rev_rdata,
    output logic        bg_xlt_vld,
    output logic [ 1:0] bg_xlt_host,
    output logic [31:0] bg_xlt_dpa_line,
    input  logic        dec_bg_xlt_vld,
    input  logic        dec_bg_xlt_hit,
    input  logic [45:0] dec_bg_xlt_line,
    output logic [ 3:0] bg_err_event,
    output logic        bg_fm_event,
    input  logic        log_reg_req,
    input  logic        log_reg_we,
    input  logic [ 7:0] log_reg_addr,
    input  logic [31:0] log_reg_wdata,
    input  logic [ 3:0] log_reg_strb,
    output logic        log_reg_done,
    output logic [31:0] log_reg_rdata,
    output logic        log_reg_err
);

  localparam int HblkLsb = 9;

  int          rev_rate;
  int          grants;
  int          errors;
  int          reg_wait;
  logic [10:0] addr_s1;
  logic [10:0] addr_s2;
  logic        data_s1;
  logic        data_s2;
  logic [31:0] answer_data;
  logic        answer_err;

  // the register answer the bench expects, from the request alone
  function automatic logic [32:0] answer(logic we, logic [7:0] addr, logic [31:0] wdata);
    logic err = (addr[1:0] != 2'b00) || (we ? addr[3:2] != 2'b11 : addr[3:2] == 2'b11);
    return {err, 8'hA5, addr, 7'd0, we, wdata[7:0]};
  endfunction

  assign bg_xlt_vld      = 1'b0;
  assign bg_xlt_host     = 2'd0;
  assign bg_xlt_dpa_line = 32'd0;
  assign bg_err_event    = 4'd0;
  assign bg_fm_event     = 1'b0;

  initial rev_rate = 5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_rev_req  <= 1'b0;
      data_s1      <= 1'b0;
      data_s2      <= 1'b0;
      log_reg_done <= 1'b0;
      reg_wait     <= 0;
    end else begin
      // reverse reads: the entry of block b carries b in host 0's block index
      data_s1 <= log_rev_req && log_rev_gnt;
      data_s2 <= data_s1;
      addr_s1 <= log_rev_addr;
      addr_s2 <= addr_s1;
      if (data_s2) begin
        grants++;
        if (map_rev_rdata[HblkLsb+:11] != addr_s2) begin
          errors++;
          $display("ERROR log model: reverse entry 0x%0x for block %0d", map_rev_rdata, addr_s2);
        end
      end
      if (log_rev_req && log_rev_gnt) begin
        log_rev_req <= 1'b0;
      end else if (!log_rev_req && $urandom_range(0, 99) < rev_rate) begin
        log_rev_req  <= 1'b1;
        log_rev_addr <= 11'($urandom);
      end

      // register accesses
      log_reg_done <= 1'b0;
      if (log_reg_req) begin
        if (log_reg_addr < 8'h40 || log_reg_addr > 8'h8F || reg_wait != 0) begin
          errors++;
          $display("ERROR log model: access to 0x%02x (wait %0d)", log_reg_addr, reg_wait);
        end
        {answer_err, answer_data} = answer(log_reg_we, log_reg_addr, log_reg_wdata);
        reg_wait <= $urandom_range(1, 6);
      end else if (reg_wait == 1) begin
        log_reg_done  <= 1'b1;
        log_reg_rdata <= answer_data;
        log_reg_err   <= answer_err;
        reg_wait      <= 0;
      end else if (reg_wait > 1) begin
        reg_wait <= reg_wait - 1;
      end
    end
  end

endmodule
