// lane descriptor cut to a 2-bit arrival number, the line and the shared bit
localparam PD_LD_SEQ_LSB = 0;
localparam PD_LD_SEQ_W = 2;
localparam PD_LD_CLINE_LSB = 2;
localparam PD_LD_SHARED = 6;
localparam PD_LD_W = 7;
