rtl/mr_pkg.sv
rtl/if/mr_wr_if.sv
rtl/if/mr_rtreq_if.sv
rtl/if/mr_rtres_if.sv
rtl/if/mr_rtcand_if.sv
rtl/if/mr_rtsel_if.sv
rtl/if/mr_row_if.sv
rtl/if/mr_col_if.sv
rtl/if/mr_credit_if.sv
rtl/if/mr_out_if.sv
rtl/if/mr_crret_if.sv
rtl/if/mr_cfg_if.sv
rtl/if/mr_cong_if.sv
rtl/mem/mr_ram_1r1w.sv
