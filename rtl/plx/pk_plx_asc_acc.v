// =============================================================================
// pk_plx_asc_acc.v : merge and run accumulators of the pass
// =============================================================================

module pk_plx_asc_acc #(
    parameter PLOT_MAX = 256
) (
    clk,
    sw_seq,
    sw_az,
    st_rdata,
    asc_mem_s2,
    asc_mem_first_s2,
    asc_id_s2,
    asc_lo_s2,
    asc_hi_s2,
    asc_age_s2,
    asc_mark_s2,
    asc_run_s2,
    asc_run_first_s2,
    asc_rlo_s2,
    asc_rhi_s2,
    asc_rcells_s2,
    asc_rsw_s2,
    asc_rswr_s2,
    asc_rpeak_s2,
    asc_rpr_s2,
    asc_rflags_s2,
    free_id_s3,
    mem_x_s3,
    mem_neg_s3,
    mem_mag_s3,
    mem_swa_s3,
    fin_entry_s3,
    fin_id_s3,
    fin_lo_s3,
    fin_hi_s3,
    fin_age_s3,
    fin_lazy_s3,
    fin_neg_s3,
    fin_mag_s3,
    fin_rn_s3,
    fin_rsw_s3,
    fin_rswr_s3,
    fin_rlo_s3,
    fin_rhi_s3,
    fin_rq_s3,
    fin_rqr_s3,
    fin_rflags_s3
);

  `include "pk_plx_defs.vh"

  localparam RSW_W = PLX_RNG_W + PLX_LVL_W;
  localparam MAG_W = PLX_AZ_W + 1;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire [PLX_SEQ_W-1:0] sw_seq;
  input wire [PLX_AZ_W-1:0] sw_az;
  input wire [PLX_ST_W-1:0] st_rdata;
  input wire asc_mem_s2;
  input wire asc_mem_first_s2;
  input wire [PLX_ID_W-1:0] asc_id_s2;
  input wire [PLX_RNG_W-1:0] asc_lo_s2;
  input wire [PLX_RNG_W-1:0] asc_hi_s2;
  input wire [PLX_AGE_W-1:0] asc_age_s2;
  input wire asc_mark_s2;
  input wire asc_run_s2;
  input wire asc_run_first_s2;
  input wire [PLX_RNG_W-1:0] asc_rlo_s2;
  input wire [PLX_RNG_W-1:0] asc_rhi_s2;
  input wire [PLX_RUN_CNT_W-1:0] asc_rcells_s2;
  input wire [PLX_RUN_SW_W-1:0] asc_rsw_s2;
  input wire [PLX_RUN_SWR_W-1:0] asc_rswr_s2;
  input wire [PLX_LVL_W-1:0] asc_rpeak_s2;
  input wire [PLX_RNG_W-1:0] asc_rpr_s2;
  input wire [PLX_PFLAGS_W-1:0] asc_rflags_s2;
  output reg [PLX_ID_W-1:0] free_id_s3;
  output reg [PLX_SW_W-1:0] mem_x_s3;
  output reg mem_neg_s3;
  output reg [MAG_W-1:0] mem_mag_s3;
  output reg [PLX_SWA_W-1:0] mem_swa_s3;
  output reg [PLX_ST_W-1:0] fin_entry_s3;
  output reg [PLX_ID_W-1:0] fin_id_s3;
  output reg [PLX_RNG_W-1:0] fin_lo_s3;
  output reg [PLX_RNG_W-1:0] fin_hi_s3;
  output reg [PLX_AGE_W-1:0] fin_age_s3;
  output reg fin_lazy_s3;
  output reg fin_neg_s3;
  output reg [MAG_W-1:0] fin_mag_s3;
  output reg [PLX_CNT_W-1:0] fin_rn_s3;
  output reg [RSW_W-1:0] fin_rsw_s3;
  output reg [PLX_SWR_W-1:0] fin_rswr_s3;
  output reg [PLX_RNG_W-1:0] fin_rlo_s3;
  output reg [PLX_RNG_W-1:0] fin_rhi_s3;
  output reg [PLX_LVL_W-1:0] fin_rq_s3;
  output reg [PLX_RNG_W-1:0] fin_rqr_s3;
  output reg [PLX_PFLAGS_W-1:0] fin_rflags_s3;

  // ===========================================================================
  // A2: merge accumulator
  // ===========================================================================
  // member fields from the store
  wire [PLX_CNT_W-1:0] m_n;
  wire [PLX_SW_W-1:0] m_sw;
  wire [PLX_SWR_W-1:0] m_swr;
  wire [PLX_SWA_W-1:0] m_swa;
  wire [PLX_RNG_W-1:0] m_rmin;
  wire [PLX_RNG_W-1:0] m_rmax;
  wire [PLX_SEQ_W-1:0] m_first;
  wire [PLX_AZ_W-1:0] m_azf;
  wire [PLX_SEQ_W-1:0] m_last;
  wire [PLX_AZ_W-1:0] m_azl;
  wire [PLX_LVL_W-1:0] m_peak;
  wire [PLX_RNG_W-1:0] m_pr;
  wire [PLX_AZ_W-1:0] m_paz;
  wire [PLX_TIME_W-1:0] m_ptime;
  wire m_valley;
  wire [PLX_LVL_W-1:0] m_vlevel;
  wire [PLX_PFLAGS_W-1:0] m_flags;

  assign m_n      = st_rdata[PLX_ST_N_LSB+:PLX_CNT_W];
  assign m_sw     = st_rdata[PLX_ST_SW_LSB+:PLX_SW_W];
  assign m_swr    = st_rdata[PLX_ST_SWR_LSB+:PLX_SWR_W];
  assign m_swa    = st_rdata[PLX_ST_SWA_LSB+:PLX_SWA_W];
  assign m_rmin   = st_rdata[PLX_ST_RMIN_LSB+:PLX_RNG_W];
  assign m_rmax   = st_rdata[PLX_ST_RMAX_LSB+:PLX_RNG_W];
  assign m_first  = st_rdata[PLX_ST_FIRST_LSB+:PLX_SEQ_W];
  assign m_azf    = st_rdata[PLX_ST_AZ_FIRST_LSB+:PLX_AZ_W];
  assign m_last   = st_rdata[PLX_ST_LAST_LSB+:PLX_SEQ_W];
  assign m_azl    = st_rdata[PLX_ST_AZ_LAST_LSB+:PLX_AZ_W];
  assign m_peak   = st_rdata[PLX_ST_PEAK_LSB+:PLX_LVL_W];
  assign m_pr     = st_rdata[PLX_ST_PEAK_R_LSB+:PLX_RNG_W];
  assign m_paz    = st_rdata[PLX_ST_PEAK_AZ_LSB+:PLX_AZ_W];
  assign m_ptime  = st_rdata[PLX_ST_TIME_LSB+:PLX_TIME_W];
  assign m_valley = st_rdata[PLX_ST_VALLEY];
  assign m_vlevel = st_rdata[PLX_ST_VLEVEL_LSB+:PLX_LVL_W];
  assign m_flags  = st_rdata[PLX_ST_FLAGS_LSB+:PLX_PFLAGS_W];

  // accumulated plot
  reg [PLX_ID_W-1:0] acc_id_q;
  reg [PLX_RNG_W-1:0] acc_lo_q;
  reg [PLX_RNG_W-1:0] acc_hi_q;
  reg [PLX_AGE_W-1:0] acc_age_q;
  reg acc_lazy_q;
  reg [PLX_CNT_W-1:0] acc_n_q;
  reg [PLX_SW_W-1:0] acc_sw_q;
  reg [PLX_SWR_W-1:0] acc_swr_q;
  reg [PLX_RNG_W-1:0] acc_rmin_q;
  reg [PLX_RNG_W-1:0] acc_rmax_q;
  reg [PLX_SEQ_W-1:0] acc_first_q;
  reg [PLX_AZ_W-1:0] acc_azf_q;
  reg [PLX_SEQ_W-1:0] acc_last_q;
  reg [PLX_AZ_W-1:0] acc_azl_q;
  reg [PLX_LVL_W-1:0] acc_peak_q;
  reg [PLX_RNG_W-1:0] acc_pr_q;
  reg [PLX_AZ_W-1:0] acc_paz_q;
  reg [PLX_TIME_W-1:0] acc_ptime_q;
  reg acc_valley_q;
  reg [PLX_LVL_W-1:0] acc_vlevel_q;
  reg [PLX_PFLAGS_W-1:0] acc_flags_q;

  // merge decisions
  wire [PLX_PFLAGS_W-1:0] mark_flag;
  wire [PLX_SEQ_W-1:0] m_back;
  wire [PLX_SEQ_W-1:0] acc_back;
  wire m_earlier;
  wire m_higher;
  wire m_younger;
  wire [PLX_AZ_W-1:0] m_azdiff;
  wire [PLX_AZ_W-1:0] fin_azdiff;

  assign mark_flag  = {{(PLX_PFLAGS_W - 1) {1'b0}}, asc_mark_s2} << PLX_PF_INCOMPLETE;
  assign m_back     = sw_seq - m_first;
  assign acc_back   = sw_seq - acc_first_q;
  assign m_earlier  = !asc_mem_first_s2 && (m_back > acc_back);
  assign m_higher   = (m_peak > acc_peak_q);
  assign m_younger  = (asc_age_s2 < acc_age_q);
  assign m_azdiff   = m_earlier ? (acc_azf_q - m_azf) : (m_azf - acc_azf_q);
  assign fin_azdiff = sw_az - acc_azf_q;

  always @(posedge clk) begin
    if (asc_mem_s2 && asc_mem_first_s2) begin
      acc_id_q     <= asc_id_s2;
      acc_lo_q     <= asc_lo_s2;
      acc_hi_q     <= asc_hi_s2;
      acc_age_q    <= asc_age_s2;
      acc_lazy_q   <= asc_mark_s2;
      acc_n_q      <= m_n;
      acc_sw_q     <= m_sw;
      acc_swr_q    <= m_swr;
      acc_rmin_q   <= m_rmin;
      acc_rmax_q   <= m_rmax;
      acc_first_q  <= m_first;
      acc_azf_q    <= m_azf;
      acc_last_q   <= m_last;
      acc_azl_q    <= m_azl;
      acc_peak_q   <= m_peak;
      acc_pr_q     <= m_pr;
      acc_paz_q    <= m_paz;
      acc_ptime_q  <= m_ptime;
      acc_valley_q <= m_valley;
      acc_vlevel_q <= m_vlevel;
      acc_flags_q  <= m_flags | mark_flag;
    end else if (asc_mem_s2) begin
      acc_n_q <= acc_n_q + m_n;
      acc_sw_q <= acc_sw_q + m_sw;
      acc_swr_q <= acc_swr_q + m_swr;
      acc_flags_q <= acc_flags_q | m_flags | mark_flag |
                     ({{(PLX_PFLAGS_W - 1) {1'b0}}, 1'b1} << PLX_PF_MERGED);
      if (m_rmin < acc_rmin_q) begin
        acc_rmin_q <= m_rmin;
      end
      if (m_rmax > acc_rmax_q) begin
        acc_rmax_q <= m_rmax;
      end
      if (m_higher) begin
        acc_id_q     <= asc_id_s2;
        acc_peak_q   <= m_peak;
        acc_pr_q     <= m_pr;
        acc_paz_q    <= m_paz;
        acc_ptime_q  <= m_ptime;
        acc_valley_q <= m_valley;
        acc_vlevel_q <= m_vlevel;
      end
      if (m_earlier) begin
        acc_first_q <= m_first;
        acc_azf_q   <= m_azf;
      end
      if (m_younger) begin
        acc_age_q  <= asc_age_s2;
        acc_last_q <= m_last;
        acc_azl_q  <= m_azl;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // A2: run accumulator
  // ---------------------------------------------------------------------------
  reg [PLX_CNT_W-1:0] racc_n_q;
  reg [RSW_W-1:0] racc_sw_q;
  reg [PLX_SWR_W-1:0] racc_swr_q;
  reg [PLX_RNG_W-1:0] racc_lo_q;
  reg [PLX_RNG_W-1:0] racc_hi_q;
  reg [PLX_LVL_W-1:0] racc_q_q;
  reg [PLX_RNG_W-1:0] racc_qr_q;
  reg [PLX_PFLAGS_W-1:0] racc_flags_q;

  wire [PLX_CNT_W-1:0] run_n_ext;
  wire [RSW_W-1:0] run_sw_ext;
  wire [PLX_SWR_W-1:0] run_swr_ext;

  assign run_n_ext   = {{(PLX_CNT_W - PLX_RUN_CNT_W) {1'b0}}, asc_rcells_s2};
  assign run_sw_ext  = {{(RSW_W - PLX_RUN_SW_W) {1'b0}}, asc_rsw_s2};
  assign run_swr_ext = {{(PLX_SWR_W - PLX_RUN_SWR_W) {1'b0}}, asc_rswr_s2};

  always @(posedge clk) begin
    if (asc_run_s2 && asc_run_first_s2) begin
      racc_n_q     <= run_n_ext;
      racc_sw_q    <= run_sw_ext;
      racc_swr_q   <= run_swr_ext;
      racc_lo_q    <= asc_rlo_s2;
      racc_hi_q    <= asc_rhi_s2;
      racc_q_q     <= asc_rpeak_s2;
      racc_qr_q    <= asc_rpr_s2;
      racc_flags_q <= asc_rflags_s2;
    end else if (asc_run_s2) begin
      racc_n_q     <= racc_n_q + run_n_ext;
      racc_sw_q    <= racc_sw_q + run_sw_ext;
      racc_swr_q   <= racc_swr_q + run_swr_ext;
      racc_flags_q <= racc_flags_q | asc_rflags_s2;
      if (asc_rhi_s2 > racc_hi_q) begin
        racc_hi_q <= asc_rhi_s2;
      end
      if (asc_rpeak_s2 > racc_q_q) begin
        racc_q_q  <= asc_rpeak_s2;
        racc_qr_q <= asc_rpr_s2;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // A3 register: member product operands, finish snapshot
  // ---------------------------------------------------------------------------
  wire [PLX_ST_W-1:0] acc_entry;

  assign acc_entry = {
    acc_flags_q,
    acc_vlevel_q,
    acc_valley_q,
    acc_ptime_q,
    acc_paz_q,
    acc_pr_q,
    acc_peak_q,
    acc_azl_q,
    acc_last_q,
    acc_azf_q,
    acc_first_q,
    acc_rmax_q,
    acc_rmin_q,
    {PLX_SWA_W{1'b0}},
    acc_swr_q,
    acc_sw_q,
    acc_n_q
  };

  always @(posedge clk) begin
    free_id_s3 <= m_higher ? acc_id_q : asc_id_s2;
    mem_x_s3 <= m_earlier ? acc_sw_q : m_sw;
    mem_neg_s3 <= !asc_mem_first_s2 && m_azdiff[PLX_AZ_W-1];
    mem_mag_s3    <= asc_mem_first_s2 ? {MAG_W{1'b0}} :
                     m_azdiff[PLX_AZ_W-1] ? ({1'b0, ~m_azdiff} + 1'b1) : {1'b0, m_azdiff};
    mem_swa_s3 <= m_swa;
    fin_entry_s3 <= acc_entry;
    fin_id_s3 <= acc_id_q;
    fin_lo_s3 <= acc_lo_q;
    fin_hi_s3 <= acc_hi_q;
    fin_age_s3 <= acc_age_q;
    fin_lazy_s3 <= acc_lazy_q;
    fin_neg_s3 <= fin_azdiff[PLX_AZ_W-1];
    fin_mag_s3 <= fin_azdiff[PLX_AZ_W-1] ? ({1'b0, ~fin_azdiff} + 1'b1) : {1'b0, fin_azdiff};
    fin_rn_s3 <= racc_n_q;
    fin_rsw_s3 <= racc_sw_q;
    fin_rswr_s3 <= racc_swr_q;
    fin_rlo_s3 <= racc_lo_q;
    fin_rhi_s3 <= racc_hi_q;
    fin_rq_s3 <= racc_q_q;
    fin_rqr_s3 <= racc_qr_q;
    fin_rflags_s3 <= racc_flags_q;
  end


endmodule
