// two sets of four ways with 2-bit tags, so lines collide within a few cycles
localparam PD_CLINE_W = 3;
localparam PD_HAZ_LINES = 8;
localparam PD_HAZ_W = 3;
