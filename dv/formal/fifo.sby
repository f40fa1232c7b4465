[tasks]
flops_d4
flops_d3
ram_d4

[options]
mode prove

[engines]
abc pdr

[script]
flops_d4: read_slang -D FORMAL -f files.f --top eu_fifo_fv -G Width=4 -G Depth=4 -G UseRam=0
flops_d3: read_slang -D FORMAL -f files.f --top eu_fifo_fv -G Width=4 -G Depth=3 -G UseRam=0
ram_d4: read_slang -D FORMAL -f files.f --top eu_fifo_fv -G Width=4 -G Depth=4 -G UseRam=1
prep -top eu_fifo_fv

[file files.f]
eu_pkg.sv
eu_ram_shape_pkg.sv
eu_ram_1r1w_macro.sv
eu_ram_1r1w.sv
eu_fifo.sv
eu_fifo_props.sv
eu_fifo_fv.sv

[files]
../../rtl/pkg/eu_pkg.sv
../../rtl/common/eu_ram_shape_pkg.sv
../../rtl/common/eu_ram_1r1w_macro.sv
../../rtl/common/eu_ram_1r1w.sv
../../rtl/common/eu_fifo.sv
eu_fifo_props.sv
eu_fifo_fv.sv
