rtl/inv/zm_inv_checker.sv
rtl/inv/zm_inv_stage_checker.sv
rtl/inv/zm_inv_product_checker.sv
rtl/inv/zm_inv_neumann_checker.sv
rtl/inv/zm_inv_nscale_checker.sv
rtl/inv/zm_inv_arb_checker.sv
rtl/inv/zm_inv_outq_checker.sv
