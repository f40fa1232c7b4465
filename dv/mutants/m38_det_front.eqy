# Run from the root of the mutant copy: eqy -j 2 -f dv/mutants/m38_det_front.eqy -d eqy_m38
# The gold design is the original tree three levels up (build/mutants/mN), the gate is the copy.
# The history macro is a black box in both, so its contents are not unrolled.
[gold]
read_slang --ignore-assertions -F ../../../rtl/common/common.f -F ../../../rtl/macros/macros.f ../../../rtl/detector/eu_det_pkg.sv ../../../rtl/detector/eu_det_front.sv --top eu_det_front --blackboxed-module fakeram7_2048x39
prep -top eu_det_front
memory_map

[gate]
read_slang --ignore-assertions -F rtl/common/common.f -F rtl/macros/macros.f rtl/detector/eu_det_pkg.sv rtl/detector/eu_det_front.sv --top eu_det_front --blackboxed-module fakeram7_2048x39
prep -top eu_det_front
memory_map

[strategy sat]
use sat
depth 2
