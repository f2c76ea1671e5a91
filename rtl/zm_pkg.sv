// ============================================================================
// zm_pkg.sv : shared widths, formats and record layouts
// ============================================================================

package zm_pkg;

  // --------------------------------------------------------------------------
  // Array limits (large build); module parameters select the small build
  // --------------------------------------------------------------------------
  localparam int unsigned MaxAnt        = 64;
  localparam int unsigned MaxLayer      = 16;
  localparam int unsigned NumSubcarrier = 3276;
  localparam int unsigned NumPrb        = 273;
  localparam int unsigned ScPerPrb      = 12;
  localparam int unsigned NumSymbol     = 14;
  localparam int unsigned NumSlotBuf    = 2;
  localparam int unsigned MaxGranule    = NumSubcarrier / 4;
  localparam int unsigned MaxJobPerSlot = 32;
  localparam int unsigned UlQueueDepth  = 96;
  localparam int unsigned DlQueueDepth  = 32;
  localparam int unsigned MaxDftSize    = 3240;
  localparam int unsigned NumDftSize    = 53;

  // --------------------------------------------------------------------------
  // Field widths
  // --------------------------------------------------------------------------
  localparam int unsigned IqWidth       = 16;
  localparam int unsigned CplxWidth     = 2 * IqWidth;
  localparam int unsigned BfpExpWidth   = 4;
  localparam int unsigned AntPerBeat    = 16;
  localparam int unsigned LlrWidth      = 8;
  localparam int unsigned LlrPerBeat    = 64;
  localparam int unsigned TagWidth      = 8;
  localparam int unsigned SlotNumWidth  = 8;
  localparam int unsigned PrbWidth      = 9;
  localparam int unsigned ScWidth       = 12;
  localparam int unsigned SymbolWidth   = 4;
  localparam int unsigned LayerWidth    = 4;
  localparam int unsigned LayerCntWidth = 5;
  localparam int unsigned AntWidth      = 6;
  localparam int unsigned GranuleWidth  = 10;
  localparam int unsigned PassWidth     = 3;
  localparam int unsigned DftSizeWidth  = 12;

  // --------------------------------------------------------------------------
  // Bus widths
  // --------------------------------------------------------------------------
  localparam int unsigned AxisWidth     = 512;
  localparam int unsigned AxisKeepWidth = AxisWidth / 8;
  localparam int unsigned AxiAddrWidth  = 64;
  localparam int unsigned AxiDataWidth  = 512;
  localparam int unsigned AxiStrbWidth  = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth    = 6;
  localparam int unsigned AxiMaxReads   = 32;
  localparam int unsigned ApbAddrWidth  = 12;
  localparam int unsigned ApbDataWidth  = 32;

  localparam int unsigned UlUserWidth   = 80;
  localparam int unsigned LlrUserWidth  = 24;
  localparam int unsigned DlUserWidth   = 16;
  localparam int unsigned DliqUserWidth = 16;

  // --------------------------------------------------------------------------
  // Numbers
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic signed [IqWidth-1:0] im;
    logic signed [IqWidth-1:0] re;
  } cplx16_t;

  // Unsigned floating value: mant * 2^(exp - 15), mant normalized (bit 15 set) unless zero
  typedef struct packed {
    logic signed [7:0] exp;
    logic [15:0]       mant;
  } ufloat_t;

  // --------------------------------------------------------------------------
  // Enumerations
  // --------------------------------------------------------------------------
  typedef enum logic [3:0] {
    MOD_QPSK   = 4'd2,
    MOD_QAM16  = 4'd4,
    MOD_QAM64  = 4'd6,
    MOD_QAM256 = 4'd8
  } modulation_e;

  typedef enum logic {
    WAVE_OFDM = 1'b0,
    WAVE_DFTS = 1'b1
  } waveform_e;

  typedef enum logic {
    INV_EXACT   = 1'b0,
    INV_NEUMANN = 1'b1
  } inv_mode_e;

  typedef enum logic [1:0] {
    CLIENT_FEEDBACK  = 2'd0,
    CLIENT_FIRSTPASS = 2'd1,
    CLIENT_DOWNLINK  = 2'd2
  } client_e;

  typedef enum logic [7:0] {
    DESC_UL_JOB     = 8'h01,
    DESC_UL_EMPTY   = 8'h02,
    DESC_DL_JOB     = 8'h11,
    DESC_UL_CPL     = 8'h81,
    DESC_DL_CPL     = 8'h91
  } desc_type_e;

  typedef enum logic [7:0] {
    ST_OK            = 8'h00,
    ST_ABORTED       = 8'h01,
    ST_SLOT_MISSING  = 8'h02,
    ST_INPUT_ERROR   = 8'h03,
    ST_AXI_ERROR     = 8'h04,
    ST_REJ_TYPE      = 8'h10,
    ST_REJ_PRB       = 8'h11,
    ST_REJ_LAYERS    = 8'h12,
    ST_REJ_PASSES    = 8'h13,
    ST_REJ_GRANULE   = 8'h14,
    ST_REJ_MOD       = 8'h15,
    ST_REJ_OVERLAP   = 8'h16,
    ST_REJ_LAST      = 8'h17,
    ST_REJ_JOB_COUNT = 8'h18,
    ST_REJ_DUPLICATE = 8'h19,
    ST_REJ_FACTORS   = 8'h1a,
    ST_REJ_SLOT_DONE = 8'h1b
  } status_e;

  // --------------------------------------------------------------------------
  // Descriptors and completion records (little-endian 32-bit words in memory)
  // --------------------------------------------------------------------------
  localparam int unsigned DescBytes = 64;
  localparam int unsigned CplBytes  = 192;
  localparam int unsigned CplBeats  = CplBytes / (AxiDataWidth / 8);

  typedef struct packed {
    logic [191:0]             reserved;
    logic [63:0]              noise_addr;
    logic [63:0]              chan_addr;
    logic [MaxLayer*4-1:0]    modulation;
    logic [7:0]               reserved3;
    logic signed [7:0]        chan_exp;
    logic [1:0]               reserved2;
    logic [NumSymbol-1:0]     symbol_mask;
    logic [4:0]               reserved1c;
    logic [2:0]               neumann_factors;
    logic [3:0]               reserved1b;
    logic [3:0]               granule;
    logic [4:0]               reserved1a;
    logic [PassWidth-1:0]     passes;
    logic [2:0]               reserved1;
    logic [LayerCntWidth-1:0] num_layers;
    logic [6:0]               reserved0b;
    logic [PrbWidth-1:0]      prb_count;
    logic [6:0]               reserved0a;
    logic [PrbWidth-1:0]      prb_start;
    logic [4:0]               flags_reserved;
    inv_mode_e                inv_mode;
    waveform_e                waveform;
    logic                     last_in_slot;
    logic [SlotNumWidth-1:0]  slot_num;
    logic [TagWidth-1:0]      tag;
    desc_type_e               desc_type;
  } ul_desc_t;

  typedef struct packed {
    logic [63:0]              reserved;
    logic [63:0]              chan_addr;
    logic [MaxLayer*16-1:0]   layer_power;
    logic signed [7:0]        chan_exp;
    logic signed [7:0]        alpha_exp;
    logic [15:0]              alpha_mant;
    logic [4:0]               reserved1c;
    logic [2:0]               neumann_factors;
    logic [18:0]              reserved1;
    logic [LayerCntWidth-1:0] num_layers;
    logic [6:0]               reserved0b;
    logic [PrbWidth-1:0]      prb_count;
    logic [6:0]               reserved0a;
    logic [PrbWidth-1:0]      prb_start;
    logic [5:0]               flags_reserved;
    inv_mode_e                inv_mode;
    logic                     last_in_slot;
    logic [SlotNumWidth-1:0]  slot_num;
    logic [TagWidth-1:0]      tag;
    desc_type_e               desc_type;
  } dl_desc_t;

  typedef struct packed {
    logic [12*32-1:0]         reserved;
    logic [MaxLayer*16-1:0]   sinr_log2;
    logic [MaxLayer*16-1:0]   gamma;
    logic [MaxLayer*16-1:0]   kappa;
    logic [MaxLayer*16-1:0]   delta;
    logic [31:0]              reserved2;
    logic [15:0]              fallback_count;
    logic [12:0]              reserved1;
    logic [PassWidth-1:0]     passes_done;
    logic [15:0]              residual_count;
    logic [15:0]              singular_count;
    status_e                  status;
    logic [SlotNumWidth-1:0]  slot_num;
    logic [TagWidth-1:0]      tag;
    desc_type_e               desc_type;
  } cpl_rec_t;

  // --------------------------------------------------------------------------
  // Stream sidebands
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [6:0]                         reserved;
    logic [SlotNumWidth-1:0]            slot_num;
    logic                               slot_start;
    logic [AntPerBeat*BfpExpWidth-1:0]  exponent;
  } ul_user_t;

  typedef struct packed {
    logic [3:0]              reserved;
    logic                    error;
    logic                    erasure;
    logic [1:0]              pass;
    logic [LayerWidth-1:0]   layer;
    logic [SymbolWidth-1:0]  symbol;
    logic [TagWidth-1:0]     tag;
  } llr_user_t;

  typedef struct packed {
    logic [6:0]              reserved;
    logic [SlotNumWidth-1:0] slot_num;
    logic                    slot_start;
  } dl_user_t;

  typedef struct packed {
    logic [5:0]              reserved;
    logic                    error;
    logic                    slot_start;
    logic [SlotNumWidth-1:0] slot_num;
  } dliq_user_t;

  // --------------------------------------------------------------------------
  // Stream beats at the ports
  // --------------------------------------------------------------------------
  typedef struct packed {
    ul_user_t               user;
    logic [AxisWidth-1:0]   data;
  } ul_beat_t;

  typedef struct packed {
    dl_user_t               user;
    logic [AxisWidth-1:0]   data;
  } dl_beat_t;

  typedef struct packed {
    dliq_user_t             user;
    logic [AxisWidth-1:0]   data;
  } dliq_beat_t;

  // --------------------------------------------------------------------------
  // Internal block streams
  // --------------------------------------------------------------------------
  // One block is one layer of one symbol of one job, in sample order
  typedef struct packed {
    logic [TagWidth-1:0]     tag;
    logic [SymbolWidth-1:0]  symbol;
    logic [LayerWidth-1:0]   layer;
    logic [1:0]              pass;
    logic                    final_pass;
    logic                    erasure;
    modulation_e             modulation;
    logic [PrbWidth-1:0]     prb_count;
  } block_tag_t;

  localparam int unsigned DftLanes = 4;

  typedef struct packed {
    cplx16_t [DftLanes-1:0] sample;
    logic                   inverse;
    block_tag_t             block;
  } dft_beat_t;

  typedef struct packed {
    cplx16_t [DftLanes-1:0] sample;
    ufloat_t [DftLanes-1:0] weight;
    block_tag_t             block;
  } sym_beat_t;

  typedef struct packed {
    logic [LlrPerBeat*LlrWidth-1:0] llr;
    logic [AxisKeepWidth-1:0]       keep;
    llr_user_t                      user;
  } llr_beat_t;

  // --------------------------------------------------------------------------
  // Slot store views
  // --------------------------------------------------------------------------
  // A slot's granule index counts 4-subcarrier units from subcarrier 0, so a
  // job's granule g sits at 3 * prb_start + g (granule 4) or
  // 3 * (prb_start + g) (granule 12), and jobs of one slot never share one
  localparam int unsigned SlotGranules   = NumSubcarrier / 4;
  localparam int unsigned SampleGroups   = MaxAnt / AntPerBeat;
  localparam int unsigned SampleGroupWidth = $clog2(SampleGroups);

  typedef struct packed {
    logic                   buffer;
    logic [SymbolWidth-1:0] symbol;
    logic [ScWidth-1:0]     subcarrier;
  } slot_row_addr_t;

  typedef struct packed {
    logic                   buffer;
    logic [SymbolWidth-1:0] symbol;
    logic [ScWidth-1:0]     subcarrier;
    logic [SampleGroupWidth-1:0] group;
  } slot_beat_addr_t;

  typedef struct packed {
    logic                   buffer;
    logic [SymbolWidth-1:0] symbol;
    logic [PrbWidth-1:0]    prb;
  } slot_exp_addr_t;

  // mf of one RE: layer p is m_p * 2^(exp - 15)
  typedef struct packed {
    logic signed [7:0]      exp;
    cplx16_t [MaxLayer-1:0] layer;
  } mf_word_t;

  // Soft-symbol means of one RE in the frequency domain, Q4.12
  typedef struct packed {cplx16_t [MaxLayer-1:0] layer;} soft_word_t;

  localparam int unsigned SlotRowAddrWidth  = $bits(slot_row_addr_t);
  localparam int unsigned SlotBeatAddrWidth = $bits(slot_beat_addr_t);
  localparam int unsigned SlotExpAddrWidth  = $bits(slot_exp_addr_t);
  localparam int unsigned ExpWordWidth      = MaxAnt * BfpExpWidth;
  localparam int unsigned MfWordWidth       = $bits(mf_word_t);
  localparam int unsigned SoftWordWidth     = $bits(soft_word_t);

  // --------------------------------------------------------------------------
  // Scheduler and equalizer records
  // --------------------------------------------------------------------------
  // Inverses of one job's granules, announced before its Gram request
  typedef struct packed {
    inv_mode_e                inv_mode;
    logic [2:0]               neumann_factors;
    logic [TagWidth-1:0]      tag;
    logic                     buffer;
    logic [1:0]               pass;
    waveform_e                waveform;
    logic [LayerCntWidth-1:0] num_layers;
    logic [3:0]               granule;
    logic [PrbWidth-1:0]      prb_start;
    logic [PrbWidth-1:0]      prb_count;
    logic [MaxLayer-1:0][15:0] layer_scale;
  } weight_job_t;

  // Per-job figures once every granule of the job is in the weight bank
  typedef struct packed {
    logic [TagWidth-1:0]        tag;
    logic                       buffer;
    logic [1:0]                 pass;
    logic [15:0]                singular_count;
    logic [15:0]                residual_count;
    logic [15:0]                fallback_count;
    logic [MaxLayer-1:0][15:0]  kappa;
    logic [MaxLayer-1:0][15:0]  gamma;
    logic [MaxLayer-1:0][15:0]  sinr_log2;
  } weight_stats_t;

  // One job on one symbol in one pass
  typedef struct packed {
    logic [TagWidth-1:0]      tag;
    logic                     buffer;
    logic [SymbolWidth-1:0]   symbol;
    logic [1:0]               pass;
    logic                     final_pass;
    logic                     erasure;
    waveform_e                waveform;
    logic [LayerCntWidth-1:0] num_layers;
    logic [3:0]               granule;
    logic [PrbWidth-1:0]      prb_start;
    logic [PrbWidth-1:0]      prb_count;
    logic [MaxLayer*4-1:0]    modulation;
  } eq_cmd_t;

  // The equalizer has read every slot-store row of one command
  typedef struct packed {
    logic [TagWidth-1:0]    tag;
    logic                   buffer;
    logic [SymbolWidth-1:0] symbol;
    logic [1:0]             pass;
  } eq_done_t;

  // --------------------------------------------------------------------------
  // AXI read and write clients
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    RD_UL_RING = 3'd0,
    RD_DL_RING = 3'd1,
    RD_CHANNEL = 3'd2,
    RD_NOISE   = 3'd3,
    RD_SPILL   = 3'd4,
    RD_DL_CHAN = 3'd5
  } rd_client_e;

  typedef struct packed {
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0]              beats;
    logic [TagWidth-1:0]     tag;
  } rd_req_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic                    error;
    logic [TagWidth-1:0]     tag;
  } rd_data_t;

  typedef struct packed {
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0]              beats;
  } wr_req_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
  } wr_data_t;

  // --------------------------------------------------------------------------
  // Register map (byte offsets)
  // --------------------------------------------------------------------------
  localparam logic [ApbAddrWidth-1:0] RegId           = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegVersion      = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegCtrl         = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegStatus       = 12'h00c;
  localparam logic [ApbAddrWidth-1:0] RegIntStatus    = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegIntEnable    = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegErrDetail    = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegErrAddrLo    = 12'h01c;
  localparam logic [ApbAddrWidth-1:0] RegErrAddrHi    = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegUlRingBaseLo = 12'h040;
  localparam logic [ApbAddrWidth-1:0] RegUlRingBaseHi = 12'h044;
  localparam logic [ApbAddrWidth-1:0] RegUlRingSize   = 12'h048;
  localparam logic [ApbAddrWidth-1:0] RegUlRingHead   = 12'h04c;
  localparam logic [ApbAddrWidth-1:0] RegUlRingTail   = 12'h050;
  localparam logic [ApbAddrWidth-1:0] RegDlRingBaseLo = 12'h060;
  localparam logic [ApbAddrWidth-1:0] RegDlRingBaseHi = 12'h064;
  localparam logic [ApbAddrWidth-1:0] RegDlRingSize   = 12'h068;
  localparam logic [ApbAddrWidth-1:0] RegDlRingHead   = 12'h06c;
  localparam logic [ApbAddrWidth-1:0] RegDlRingTail   = 12'h070;
  localparam logic [ApbAddrWidth-1:0] RegCplRingBaseLo = 12'h080;
  localparam logic [ApbAddrWidth-1:0] RegCplRingBaseHi = 12'h084;
  localparam logic [ApbAddrWidth-1:0] RegCplRingSize   = 12'h088;
  localparam logic [ApbAddrWidth-1:0] RegCplRingHead   = 12'h08c;
  localparam logic [ApbAddrWidth-1:0] RegCplRingTail   = 12'h090;
  localparam logic [ApbAddrWidth-1:0] RegSpillBaseLo  = 12'h0a0;
  localparam logic [ApbAddrWidth-1:0] RegSpillBaseHi  = 12'h0a4;
  localparam logic [ApbAddrWidth-1:0] RegResidBound   = 12'h0c0;
  localparam logic [ApbAddrWidth-1:0] RegPivotMin     = 12'h0c4;
  localparam logic [ApbAddrWidth-1:0] RegDlShare      = 12'h0c8;
  localparam logic [ApbAddrWidth-1:0] RegCntSlotCycles = 12'h100;
  localparam logic [ApbAddrWidth-1:0] RegCntInStall    = 12'h104;
  localparam logic [ApbAddrWidth-1:0] RegCntDropSlots  = 12'h108;
  localparam logic [ApbAddrWidth-1:0] RegCntUlJobs     = 12'h10c;
  localparam logic [ApbAddrWidth-1:0] RegCntDlJobs     = 12'h110;

  localparam logic [31:0] IdValue      = 32'h5a4d_494d;
  localparam logic [15:0] VersionValue = 16'h0001;

  // Interrupt status bits
  localparam int unsigned IntCompletion = 0;
  localparam int unsigned IntUlRingErr  = 1;
  localparam int unsigned IntDlRingErr  = 2;
  localparam int unsigned IntCplRingErr = 3;
  localparam int unsigned IntSlotDrop   = 4;
  localparam int unsigned IntInputErr   = 5;
  localparam int unsigned IntDlErr      = 6;
  localparam int unsigned IntFlushDone  = 7;
  localparam int unsigned NumIntBits    = 8;

  // --------------------------------------------------------------------------
  // Number conversion
  // --------------------------------------------------------------------------
  localparam int unsigned ConvertExpWidth = 12;

  typedef logic signed [ConvertExpWidth-1:0] convert_exp_t;

  function automatic logic [6:0] msb64(logic [63:0] value);
    msb64 = '0;
    for (int i = 0; i < 64; i++) begin
      if (value[i]) begin
        msb64 = 7'(i);
      end
    end
  endfunction

  // Unsigned integer with frac fraction bits to ufloat_t
  function automatic ufloat_t to_ufloat(logic [63:0] value, logic [6:0] frac);
    logic         [ 6:0] top;
    logic         [16:0] mant;
    convert_exp_t        exponent;
    to_ufloat = '0;
    if (value != '0) begin
      top = msb64(value);
      // Shift to one bit below the mantissa, then round, so the add is 18 bits
      if (top > 7'd15) begin
        mant = 17'((18'(value >> (top - 7'd16)) + 18'd1) >> 1);
      end else begin
        mant = 17'({1'b0, value} << (7'd15 - top));
      end
      exponent = convert_exp_t'(top) - convert_exp_t'(frac);
      if (mant[16]) begin
        to_ufloat.mant = 16'h8000;
        to_ufloat.exp  = 8'(exponent + convert_exp_t'(1));
      end else begin
        to_ufloat.mant = mant[15:0];
        to_ufloat.exp  = 8'(exponent);
      end
    end
  endfunction

endpackage
