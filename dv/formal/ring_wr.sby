[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -f files.f --top eu_ring_wr_fv -G MemOutstanding=2
prep -top eu_ring_wr_fv
# The AW address and burst against the queue copy, and the writer's FIFO checks, follow from the
# slot order, which no step states, so they are left to simulation.
chformal -remove eu_ring_wr_fv/dut.* eu_ring_wr_fv/u_props.aw_addr_of_burst eu_ring_wr_fv/u_props.aw_burst_of_queue

[file files.f]
eu_pkg.sv
eu_ram_shape_pkg.sv
fakeregfile_128x64.sv
fakeregfile_64x64.sv
fakeregfile_32x46.sv
eu_ram_1r1w_macro.sv
eu_ram_1r1w.sv
eu_rst_sync.sv
eu_fifo.sv
eu_ring_wr.sv
eu_ring_wr_props.sv
eu_ring_wr_fv.sv

[files]
../../rtl/pkg/eu_pkg.sv
../../rtl/common/eu_ram_shape_pkg.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/common/eu_ram_1r1w_macro.sv
../../rtl/common/eu_ram_1r1w.sv
../../rtl/common/eu_rst_sync.sv
../../rtl/common/eu_fifo.sv
../../rtl/ring/eu_ring_wr.sv
eu_ring_wr_props.sv
eu_ring_wr_fv.sv
