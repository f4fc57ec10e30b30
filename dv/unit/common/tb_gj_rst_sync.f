-f rtl/common/common.f
dv/unit/common/tb_gj_rst_sync.sv
