// hazard table organization, read after pd_params.vh
localparam HAZ_WAYS = 4;
localparam HAZ_WAY_W = 2;
localparam HAZ_SET_W = PD_HAZ_W - HAZ_WAY_W;
localparam HAZ_SETS = PD_HAZ_LINES / HAZ_WAYS;
localparam HAZ_TAG_W = PD_CLINE_W - HAZ_SET_W;
// the set index is the exclusive OR of the line cut into HAZ_SET_W-bit fields
localparam HAZ_FOLDS = (PD_CLINE_W + HAZ_SET_W - 1) / HAZ_SET_W;
