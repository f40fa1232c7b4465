[tasks]
n4
n9

[options]
mode prove

[engines]
abc pdr

[script]
n4: read_slang -D FORMAL eu_rr_arb.sv eu_rr_arb_props.sv eu_rr_arb_fv.sv --top eu_rr_arb_fv -G N=4
n9: read_slang -D FORMAL eu_rr_arb.sv eu_rr_arb_props.sv eu_rr_arb_fv.sv --top eu_rr_arb_fv -G N=9
prep -top eu_rr_arb_fv

[files]
../../rtl/common/eu_rr_arb.sv
eu_rr_arb_props.sv
eu_rr_arb_fv.sv
