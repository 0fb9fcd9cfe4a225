// four entries shared by both lanes, two hosts, four lines and two ways per
// lane, two translation pipes, and a tick of at most three cycles
localparam PD_HOSTS = 2;
localparam PD_HOST_W = 1;
localparam PD_CHANS = 2;
localparam PD_CLINE_W = 2;
localparam PD_SF_SET_W = 1;
localparam PD_SF_WAYS = 2;
localparam PD_SF_WAY_W = 1;
localparam PD_TRK_ENTRIES = 4;
localparam PD_TRK_ENTRY_W = 2;
localparam PD_TRK_ID_W = 2;
localparam PD_SF_XLT_PIPES = 2;
localparam PD_SF_TICK_W = 2;
localparam PD_SF_TO_TICKS = 3;
