# ============================================================================
# wrr_arb.sby : zm_wrr_arb share and bounded wait, unbounded proof
# ============================================================================

[tasks]
fixed
free

[options]
mode prove

[engines]
abc pdr

[script]
fixed: read_slang -G FIXED_SHARE=1 --top zm_wrr_arb_formal zm_wrr_arb.sv zm_wrr_arb_formal.sv
free: read_slang -G FIXED_SHARE=0 --top zm_wrr_arb_formal zm_wrr_arb.sv zm_wrr_arb_formal.sv
prep -top zm_wrr_arb_formal

[files]
rtl/common/zm_wrr_arb.sv
dv/formal/wrr_arb/zm_wrr_arb_formal.sv
