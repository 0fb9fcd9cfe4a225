// two sets of four ways with 3-bit tags, so a fifth line can meet a full set,
// and two park slots
localparam PD_CLINE_W = 4;
localparam PD_HAZ_LINES = 8;
localparam PD_HAZ_W = 3;
localparam PD_PARK_DEPTH = 2;
localparam PD_PARK_W = 1;
localparam PD_STOP_SLACK = 4;
