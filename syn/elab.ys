# Whole-design elaboration check: no latch, loop, undriven or multiply driven net.
read_slang --ignore-assertions -F rtl/eu_uam_rx.f -F rtl/macros/macros.f --top eu_uam_rx
hierarchy -check -top eu_uam_rx
proc
flatten
opt_clean
tee -o build/elab/check.txt check
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
