# Run from the root of the mutant copy: eqy -j 3 -f dv/mutants/m13_ddc.eqy -d eqy_m13
# The gold design is the original tree three levels up (build/survivors/mN), the gate is the copy.
[gold]
read_slang --ignore-assertions -F ../../../rtl/common/common.f -F ../../../rtl/macros/macros.f ../../../rtl/capture/eu_ddc_sin_rom.sv ../../../rtl/capture/eu_cic_stage.sv ../../../rtl/capture/eu_ddc.sv --top eu_ddc
hierarchy -top eu_ddc
prep -top eu_ddc
memory_map

[gate]
read_slang --ignore-assertions -F rtl/common/common.f -F rtl/macros/macros.f rtl/capture/eu_ddc_sin_rom.sv rtl/capture/eu_cic_stage.sv rtl/capture/eu_ddc.sv --top eu_ddc
hierarchy -top eu_ddc
prep -top eu_ddc
memory_map

[strategy sat]
use sat
depth 2

