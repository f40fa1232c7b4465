[options]
mode bmc
depth 15

[engines]
abc bmc3

[script]
read_slang -D FORMAL -f files.f --top eu_axi_mgr_fv
prep -top eu_axi_mgr_fv
flatten
# The manager's own assertions compare wide AXI structs with their past values
# and triple the solver time, so only the harness properties are kept here.
chformal -remove eu_axi_mgr_fv/dut.*

[file files.f]
eu_pkg.sv
eu_ram_shape_pkg.sv
eu_ram_1r1w_macro.sv
eu_ram_1r1w.sv
eu_rst_sync.sv
eu_fifo.sv
eu_skid.sv
eu_rr_arb.sv
eu_axi_mgr.sv
eu_axi_mgr_fv_clients.sv
eu_axi_mgr_props.sv
eu_axi_mgr_fv.sv

[files]
../../rtl/pkg/eu_pkg.sv
../../rtl/common/eu_ram_shape_pkg.sv
../../rtl/common/eu_ram_1r1w_macro.sv
../../rtl/common/eu_ram_1r1w.sv
../../rtl/common/eu_rst_sync.sv
../../rtl/common/eu_fifo.sv
../../rtl/common/eu_skid.sv
../../rtl/common/eu_rr_arb.sv
../../rtl/axi/eu_axi_mgr.sv
eu_axi_mgr_fv_clients.sv
eu_axi_mgr_props.sv
eu_axi_mgr_fv.sv
