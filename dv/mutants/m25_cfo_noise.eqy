# Run from the root of the mutant copy: eqy -j 2 -f dv/mutants/m25_cfo_noise.eqy -d eqy_m25
# The gold design is the original tree three levels up (build/survivors/mN), the gate is the copy.
[gold]
read_slang --ignore-assertions -F ../../../rtl/common/common.f -F ../../../rtl/macros/macros.f ../../../rtl/cfo/eu_cfo_pkg.sv ../../../rtl/cfo/eu_cfo_noise.sv --top eu_cfo_noise
prep -top eu_cfo_noise
memory_map

[gate]
read_slang --ignore-assertions -F rtl/common/common.f -F rtl/macros/macros.f rtl/cfo/eu_cfo_pkg.sv rtl/cfo/eu_cfo_noise.sv --top eu_cfo_noise
prep -top eu_cfo_noise
memory_map

[strategy sat]
use sat
depth 2
