rtl/common/cps_pkg.sv
rtl/if/cps_ingress_if.sv
rtl/if/cps_voq_if.sv
rtl/if/cps_accept_if.sv
rtl/if/cps_stream_if.sv
rtl/if/cps_hdr_if.sv
rtl/ram/fakeram7_256x256.sv
rtl/ram/fakeram7_64x256.sv
rtl/ram/fakeram7_256x32.sv
rtl/ram/fakeram7_64x28.sv
rtl/ram/fakeregfile_64x64.sv
rtl/ram/fakeregfile_32x46.sv
rtl/ram/cps_ram_1rw.sv
rtl/ram/cps_ram_1r1w.sv
rtl/buf/cps_buf_free.sv
rtl/buf/cps_buf_store.sv
rtl/buf/cps_buf_voq.sv
rtl/buf/cps_buf_stream.sv
rtl/buf/cps_buf_vc.sv
rtl/buf/cps_buf_ur.sv
rtl/buf/cps_buf.sv
rtl/buf/cps_buf_checker.sv
rtl/buf/cps_buf_ur_checker.sv
rtl/buf/cps_buf_bind.sv
rtl/buf/cps_buf_free_checker.sv
rtl/buf/cps_buf_free_bind.sv
dv/unit/buf/ram_deep_harness.sv
dv/unit/buf/free_list_harness.sv
dv/unit/buf/cps_buf_tb.sv
