rtl/inv/zm_inv_pkg.sv
rtl/inv/zm_inv_ufloat.sv
rtl/inv/zm_inv_form.sv
rtl/inv/zm_inv_ldl_lane.sv
rtl/inv/zm_inv_ldl_stage.sv
rtl/inv/zm_inv_yscale.sv
rtl/inv/zm_inv_product_lane.sv
rtl/inv/zm_inv_product.sv
rtl/inv/zm_inv_xformat.sv
rtl/inv/zm_inv_neumann.sv
rtl/inv/zm_inv_nscale.sv
rtl/inv/zm_inv_resid.sv
rtl/inv/zm_inv_arb.sv
rtl/inv/zm_inv_outq.sv
rtl/inv/zm_inv.sv
