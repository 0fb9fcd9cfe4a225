+define+PD_ASAP7_MACROS
rtl/common/asap7/pd_ram_1p_tile.v
rtl/common/asap7/pd_ram_1r1w_tile.v
