// ============================================================================
// zm_dma_desc_check.sv : job descriptor field validation
// ============================================================================

module zm_dma_desc_check
  import zm_pkg::*;
  import zm_dma_pkg::*;
#(
    parameter bit          DOWNLINK  = 1'b0,
    parameter int unsigned NUM_LAYER = 16
) (
    input  logic    [DescBits-1:0] desc,
    output status_e                status
);

  localparam int unsigned MaxDftPrb = MaxDftSize / ScPerPrb;

  // PRB counts whose DFT size 12 * n has no prime factor above 5
  function automatic logic [MaxDftPrb:0] smooth_table();
    logic        [MaxDftPrb:0] table_bits;
    int unsigned               value;
    table_bits = '0;
    for (int n = 1; n <= MaxDftPrb; n++) begin
      value = n;
      while (value % 2 == 0) value = value / 2;
      while (value % 3 == 0) value = value / 3;
      while (value % 5 == 0) value = value / 5;
      table_bits[n] = (value == 1);
    end
    return table_bits;
  endfunction

  localparam logic [MaxDftPrb:0] Smooth = smooth_table();

  ul_desc_t ul;
  dl_desc_t dl;

  assign ul = ul_desc_t'(desc);
  assign dl = dl_desc_t'(desc);

  // ==========================================================================
  // Common fields
  // ==========================================================================
  logic      [     PrbWidth-1:0] prb_start;
  logic      [     PrbWidth-1:0] prb_count;
  logic      [LayerCntWidth-1:0] num_layers;
  logic      [              2:0] factors;
  inv_mode_e                     inv_mode;
  logic      [       PrbWidth:0] prb_end;
  logic                          type_ok;
  logic                          field_check;
  logic                          prb_ok;
  logic                          layers_ok;
  logic                          factors_ok;

  always_comb begin
    if (DOWNLINK) begin
      prb_start   = dl.prb_start;
      prb_count   = dl.prb_count;
      num_layers  = dl.num_layers;
      factors     = dl.neumann_factors;
      inv_mode    = dl.inv_mode;
      type_ok     = (dl.desc_type == DESC_DL_JOB);
      field_check = 1'b1;
    end else begin
      prb_start   = ul.prb_start;
      prb_count   = ul.prb_count;
      num_layers  = ul.num_layers;
      factors     = ul.neumann_factors;
      inv_mode    = ul.inv_mode;
      type_ok     = (ul.desc_type == DESC_UL_JOB) || (ul.desc_type == DESC_UL_EMPTY);
      // An empty-slot descriptor carries no job fields
      field_check = (ul.desc_type == DESC_UL_JOB);
    end
  end

  assign prb_end    = {1'b0, prb_start} + {1'b0, prb_count};
  assign layers_ok  = (num_layers != '0) && (num_layers <= LayerCntWidth'(NUM_LAYER));
  assign factors_ok = (inv_mode != INV_NEUMANN) || ((factors != '0) && (factors <= 3'd4));

  // ==========================================================================
  // Uplink fields
  // ==========================================================================
  logic dft_ok;
  logic passes_ok;
  logic granule_ok;
  logic mod_ok;

  assign dft_ok     = (ul.waveform != WAVE_DFTS)
                      || ((prb_count <= PrbWidth'(MaxDftPrb)) && Smooth[prb_count]);
  assign passes_ok = (ul.passes != '0) && (ul.passes <= 3'd4);
  assign granule_ok = (ul.granule == 4'd4) || (ul.granule == 4'd12);

  always_comb begin
    mod_ok = 1'b1;
    for (int l = 0; l < NUM_LAYER; l++) begin
      if (LayerCntWidth'(l) < num_layers) begin
        case (ul.modulation[4*l+:4])
          MOD_QPSK, MOD_QAM16, MOD_QAM64, MOD_QAM256: ;
          default: mod_ok = 1'b0;
        endcase
      end
    end
  end

  assign prb_ok = (prb_count != '0) && (prb_end <= (PrbWidth + 1)'(NumPrb)) && (DOWNLINK || dft_ok);

  // ==========================================================================
  // First failing check
  // ==========================================================================
  always_comb begin
    if (!type_ok) begin
      status = ST_REJ_TYPE;
    end else if (!field_check) begin
      status = ST_OK;
    end else if (!prb_ok) begin
      status = ST_REJ_PRB;
    end else if (!layers_ok) begin
      status = ST_REJ_LAYERS;
    end else if (!DOWNLINK && !passes_ok) begin
      status = ST_REJ_PASSES;
    end else if (!DOWNLINK && !granule_ok) begin
      status = ST_REJ_GRANULE;
    end else if (!DOWNLINK && !mod_ok) begin
      status = ST_REJ_MOD;
    end else if (!factors_ok) begin
      status = ST_REJ_FACTORS;
    end else begin
      status = ST_OK;
    end
  end

  logic unused_desc;
  assign unused_desc = ^{ul, dl};

endmodule
