module pd_ram_bench #(
    parameter bit TWO_PORT = 1'b0,
    parameter int DEPTH    = 256,
    parameter int WIDTH    = 32,
    parameter int SALT     = 1,
    parameter int CYCLES   = 20000
) (
    input  logic clk,
    input  int   seed,
    output logic done,
    output int   checks,
    output int   errors
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int WORDS = (WIDTH + 31) / 32;

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  // the one-port RAM takes the write address on a write, the read address otherwise
  if (TWO_PORT) begin : g_1r1w
    pd_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );
  end else begin : g_1p
    pd_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk  (clk),
        .en   (we || re),
        .we   (we),
        .addr (we ? waddr : raddr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end

  // reference: contents and the two reads in flight
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] flight_data[2];
  logic flight_read[2];
  logic [WIDTH-1:0] expected;
  logic expected_known;
  logic [31:0] state;

  function automatic logic [31:0] next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS*32-1:0] word;
    for (int i = 0; i < WORDS; i++) begin
      word[i*32+:32] = next_random();
    end
    return word[WIDTH-1:0];
  endfunction

  // a read sees the contents before a write at the same edge
  task automatic drive(input logic op_we, input int op_waddr, input logic op_re,
                       input int op_raddr);
    logic [WIDTH-1:0] value;
    value = random_word();
    we <= op_we;
    waddr <= ADDR_W'(op_waddr);
    wdata <= value;
    re <= op_re;
    raddr <= ADDR_W'(op_raddr);
    flight_read[1] = flight_read[0];
    flight_data[1] = flight_data[0];
    flight_read[0] = op_re;
    flight_data[0] = model[op_raddr];
    if (op_we) begin
      model[op_waddr] = value;
    end
  endtask

  task automatic check();
    if (flight_read[1]) begin
      expected = flight_data[1];
      expected_known = 1'b1;
    end
    if (expected_known) begin
      checks++;
      if (rdata !== expected) begin
        errors++;
        if (errors <= 5) begin
          $display("%m %0dx%0d: rdata %h, expected %h", DEPTH, WIDTH, rdata, expected);
        end
      end
    end
  endtask

  initial begin
    done = 1'b0;
    checks = 0;
    errors = 0;
    expected_known = 1'b0;
    flight_read[0] = 1'b0;
    flight_read[1] = 1'b0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    #1;
    state = seed * 32'h9E3779B1 ^ SALT * 32'h85EBCA6B;
    if (state == 0) state = 32'h1;

    // fill every word, the two-port RAM reading behind the writes
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      check();
      drive(1'b1, a, TWO_PORT && a > 0, (a > 0) ? a - 1 : 0);
    end

    // random traffic: on two ports some reads of the word written in the
    // same cycle, on one port a read, a write or an idle cycle
    for (int n = 0; n < CYCLES; n++) begin
      int   target_w;
      int   target_r;
      logic do_we;
      logic do_re;
      @(negedge clk);
      check();
      do_we = next_random() % 100 < 45;
      do_re = next_random() % 100 < 60;
      if (!TWO_PORT && do_we) begin
        do_re = 1'b0;
      end
      target_w = int'(next_random() % DEPTH);
      target_r = (next_random() % 100 < 15) ? target_w : int'(next_random() % DEPTH);
      drive(do_we, target_w, do_re, target_r);
    end

    // drain and watch the held value
    for (int n = 0; n < 4; n++) begin
      @(negedge clk);
      check();
      drive(1'b0, 0, 1'b0, 0);
    end
    done = 1'b1;
  end

endmodule
