rtl/ptd_pkg.sv
rtl/ptd_array_pkg.sv
rtl/ptd_siso_pkg.sv
rtl/ptd_half_if.sv
rtl/ptd_siso_ctl_if.sv
rtl/ptd_llr_rd_if.sv
rtl/ptd_ext_rd_if.sv
rtl/ptd_ext_wr_if.sv
rtl/ptd_ram_1r1w.sv
rtl/ptd_array_fetch.sv
rtl/ptd_siso_array.sv
syn/ptd_siso_array_flat.sv
formal/ptd_array_pool_stub.sv
formal/ptd_array_rowbuf_stub.sv
formal/ptd_array_tail_stub.sv
formal/ptd_siso_engine_stub.sv
formal/ptd_formal_calm.sv
formal/ptd_formal_siso_array.sv
