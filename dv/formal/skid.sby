[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL eu_skid.sv eu_skid_props.sv eu_skid_fv.sv --top eu_skid_fv -G Width=4
prep -top eu_skid_fv

[files]
../../rtl/common/eu_skid.sv
eu_skid_props.sv
eu_skid_fv.sv
