rtl/common/crw_ecc_pkg.sv
rtl/common/crw_secded_enc.sv
rtl/common/crw_secded_dec.sv
rtl/common/crw_fifo.sv
rtl/common/crw_ram_flop.sv
rtl/common/crw_credit.sv
rtl/common/crw_credit_init.sv
rtl/common/crw_rr_arb.sv
rtl/common/crw_rst_sync.sv
rtl/common/crw_ram_sp.sv
rtl/common/crw_ram_1r1w.sv
