// =============================================================================
// pk_plx_asc_end.v : component finish, store and list writes
// =============================================================================

module pk_plx_asc_end #(
    parameter PLOT_MAX = 256
) (
    clk,
    rst_n,
    pass_start,
    sw_seq,
    sw_az,
    sw_time,
    sw_elapsed,
    cfg_gap_az,
    cfg_split_drop,
    open_cnt,
    bnd_s3,
    bnd_pos_s3,
    bnd_kind_s3,
    end_s3,
    cls_s3,
    cls_id_s3,
    cls_flags_s3,
    free_s3,
    free_id_s3,
    mem_s3,
    mem_first_s3,
    mem_x_s3,
    mem_neg_s3,
    mem_mag_s3,
    mem_swa_s3,
    fin_s3,
    fin_type_s3,
    fin_trunc_s3,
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
    fin_rflags_s3,
    id_alloc_id,
    id_alloc,
    st_busy,
    st_wr,
    st_wr_id,
    st_wr_data,
    close_req,
    close_id,
    close_flags,
    free_valid,
    free_id,
    new_plot,
    closed,
    plot_full,
    list_wr,
    list_wr_data,
    bq_wr,
    bq_wr_data,
    pass_done
);

  `include "pk_plx_defs.vh"

  // ---------------------------------------------------------------------------
  // Finish kinds and widths
  // ---------------------------------------------------------------------------
  localparam [1:0] FIN_AGE = 2'd0;
  localparam [1:0] FIN_NEW = 2'd1;
  localparam [1:0] FIN_EXT = 2'd2;

  localparam RSW_W = PLX_RNG_W + PLX_LVL_W;
  localparam MAG_W = PLX_AZ_W + 1;
  localparam MEM_P_W = PLX_SW_W + MAG_W;
  localparam EXT_P_W = RSW_W + MAG_W;
  localparam [PLX_AGE_W-1:0] AGE_MAX = PLX_AGE_MAX;
  localparam [PLX_OPEN_W-1:0] OPEN_MAX = PLOT_MAX[PLX_OPEN_W-1:0];
  localparam HELD_W = PLX_LE_LAZY + 1;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire pass_start;
  input wire [PLX_SEQ_W-1:0] sw_seq;
  input wire [PLX_AZ_W-1:0] sw_az;
  input wire [PLX_TIME_W-1:0] sw_time;
  input wire [PLX_SEQ_W-1:0] sw_elapsed;
  input wire [PLX_GAP_AZ_W-1:0] cfg_gap_az;
  input wire [PLX_SPLIT_DROP_W-1:0] cfg_split_drop;
  input wire [PLX_OPEN_W-1:0] open_cnt;
  input wire bnd_s3;
  input wire [PLX_RNG_W-1:0] bnd_pos_s3;
  input wire bnd_kind_s3;
  input wire end_s3;
  input wire cls_s3;
  input wire [PLX_ID_W-1:0] cls_id_s3;
  input wire [PLX_PFLAGS_W-1:0] cls_flags_s3;
  input wire free_s3;
  input wire [PLX_ID_W-1:0] free_id_s3;
  input wire mem_s3;
  input wire mem_first_s3;
  input wire [PLX_SW_W-1:0] mem_x_s3;
  input wire mem_neg_s3;
  input wire [MAG_W-1:0] mem_mag_s3;
  input wire [PLX_SWA_W-1:0] mem_swa_s3;
  input wire fin_s3;
  input wire [1:0] fin_type_s3;
  input wire fin_trunc_s3;
  input wire [PLX_ST_W-1:0] fin_entry_s3;
  input wire [PLX_ID_W-1:0] fin_id_s3;
  input wire [PLX_RNG_W-1:0] fin_lo_s3;
  input wire [PLX_RNG_W-1:0] fin_hi_s3;
  input wire [PLX_AGE_W-1:0] fin_age_s3;
  input wire fin_lazy_s3;
  input wire fin_neg_s3;
  input wire [MAG_W-1:0] fin_mag_s3;
  input wire [PLX_CNT_W-1:0] fin_rn_s3;
  input wire [RSW_W-1:0] fin_rsw_s3;
  input wire [PLX_SWR_W-1:0] fin_rswr_s3;
  input wire [PLX_RNG_W-1:0] fin_rlo_s3;
  input wire [PLX_RNG_W-1:0] fin_rhi_s3;
  input wire [PLX_LVL_W-1:0] fin_rq_s3;
  input wire [PLX_RNG_W-1:0] fin_rqr_s3;
  input wire [PLX_PFLAGS_W-1:0] fin_rflags_s3;
  input wire [PLX_ID_W-1:0] id_alloc_id;
  output wire id_alloc;
  output wire st_busy;
  output wire st_wr;
  output wire [PLX_ID_W-1:0] st_wr_id;
  output wire [PLX_ST_W-1:0] st_wr_data;
  output wire close_req;
  output wire [PLX_ID_W-1:0] close_id;
  output wire [PLX_PFLAGS_W-1:0] close_flags;
  output wire free_valid;
  output wire [PLX_ID_W-1:0] free_id;
  output wire new_plot;
  output wire closed;
  output wire plot_full;
  output wire list_wr;
  output wire [PLX_LE_W-1:0] list_wr_data;
  output wire bq_wr;
  output wire [PLX_BQ_W-1:0] bq_wr_data;
  output wire pass_done;

  // ===========================================================================
  // A3: split test, ageing, product stage 1
  // ===========================================================================
  wire [PLX_LVL_W-1:0] e3_peak;
  wire e3_valley;
  wire [PLX_LVL_W-1:0] e3_vlevel;
  wire e3_drop_on;
  wire e3_split;
  wire [PLX_LVL_W:0] e3_v_plus;
  wire [PLX_LVL_W:0] e3_q_plus;
  wire [PLX_SEQ_W:0] e3_age_sum;
  wire [PLX_AGE_W-1:0] e3_age;
  reg e3_valley_next;
  reg [PLX_LVL_W-1:0] e3_vlevel_next;

  assign e3_peak = fin_entry_s3[PLX_ST_PEAK_LSB+:PLX_LVL_W];
  assign e3_valley = fin_entry_s3[PLX_ST_VALLEY];
  assign e3_vlevel = fin_entry_s3[PLX_ST_VLEVEL_LSB+:PLX_LVL_W];
  assign e3_drop_on = (cfg_split_drop != {PLX_SPLIT_DROP_W{1'b0}});
  assign e3_v_plus = {1'b0, e3_vlevel} + {1'b0, cfg_split_drop};
  assign e3_q_plus = {1'b0, fin_rq_s3} + {1'b0, cfg_split_drop};
  assign e3_split   = (fin_type_s3 == FIN_EXT) && e3_drop_on && e3_valley &&
                      ({1'b0, fin_rq_s3} >= e3_v_plus);

  always @(*) begin
    e3_valley_next = e3_valley;
    e3_vlevel_next = e3_vlevel;
    if (e3_drop_on) begin
      if (fin_rq_s3 > e3_peak) begin
        e3_valley_next = 1'b0;
      end else if (e3_valley) begin
        if (fin_rq_s3 < e3_vlevel) begin
          e3_vlevel_next = fin_rq_s3;
        end
      end else if ({1'b0, e3_peak} >= e3_q_plus) begin
        e3_valley_next = 1'b1;
        e3_vlevel_next = fin_rq_s3;
      end
    end
  end

  assign e3_age_sum = {{(PLX_SEQ_W + 1 - PLX_AGE_W) {1'b0}}, fin_age_s3} + {1'b0, sw_elapsed};
  assign e3_age = (e3_age_sum > {{(PLX_SEQ_W + 1 - PLX_AGE_W) {1'b0}}, AGE_MAX}) ?
                  AGE_MAX : e3_age_sum[PLX_AGE_W-1:0];

  // Products are read two cycles later. Azimuth sums are kept modulo
  // 2^52, so the top product bit is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MEM_P_W-1:0] mem_p;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EXT_P_W-1:0] ext_p;

  pk_mul2 #(
      .A_W(PLX_SW_W),
      .B_W(MAG_W)
  ) u_mem_mul (
      .clk  (clk),
      .rst_n(rst_n),
      .a    (mem_x_s3),
      .b    (mem_mag_s3),
      .p    (mem_p)
  );

  pk_mul2 #(
      .A_W(RSW_W),
      .B_W(MAG_W)
  ) u_ext_mul (
      .clk  (clk),
      .rst_n(rst_n),
      .a    (fin_rsw_s3),
      .b    (fin_mag_s3),
      .p    (ext_p)
  );

  // ---------------------------------------------------------------------------
  // A3 to A5 carry
  // ---------------------------------------------------------------------------
  // Finish data loads only with a finish, so it is still in place in the
  // empty slot that follows an extending component.
  reg [4:0] e_slot_s4;
  reg [4:0] e_slot_s5;
  reg [2:0] e_mem_s4;
  reg [2:0] e_mem_s5;
  reg [PLX_SWA_W-1:0] e_swa_s4;
  reg [PLX_SWA_W-1:0] e_swa_s5;
  reg [PLX_ID_W-1:0] e_cls_id_s4;
  reg [PLX_ID_W-1:0] e_cls_id_s5;
  reg [PLX_PFLAGS_W-1:0] e_cls_flags_s4;
  reg [PLX_PFLAGS_W-1:0] e_cls_flags_s5;
  reg [PLX_ID_W-1:0] e_free_id_s4;
  reg [PLX_ID_W-1:0] e_free_id_s5;
  reg [PLX_RNG_W-1:0] e_bpos_s4;
  reg [PLX_RNG_W-1:0] e_bpos_s5;
  reg e_bkind_s4;
  reg e_bkind_s5;

  // slot bits: boundary, end, close, free, finish
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_slot_s4 <= 5'd0;
      e_slot_s5 <= 5'd0;
      e_mem_s4  <= 3'd0;
      e_mem_s5  <= 3'd0;
    end else begin
      e_slot_s4 <= {bnd_s3, end_s3, cls_s3, free_s3, fin_s3};
      e_slot_s5 <= e_slot_s4;
      e_mem_s4  <= {mem_s3, mem_first_s3, mem_neg_s3};
      e_mem_s5  <= e_mem_s4;
    end
  end

  always @(posedge clk) begin
    e_swa_s4       <= mem_swa_s3;
    e_swa_s5       <= e_swa_s4;
    e_cls_id_s4    <= cls_id_s3;
    e_cls_id_s5    <= e_cls_id_s4;
    e_cls_flags_s4 <= cls_flags_s3;
    e_cls_flags_s5 <= e_cls_flags_s4;
    e_free_id_s4   <= free_id_s3;
    e_free_id_s5   <= e_free_id_s4;
    e_bpos_s4      <= bnd_pos_s3;
    e_bpos_s5      <= e_bpos_s4;
    e_bkind_s4     <= bnd_kind_s3;
    e_bkind_s5     <= e_bkind_s4;
  end

  reg [1:0] f_type_s4;
  reg f_trunc_s4;
  reg f_split_s4;
  reg f_ext_neg_s4;
  reg [PLX_ST_W-1:0] f_entry_s4;
  reg [PLX_ID_W-1:0] f_id_s4;
  reg [PLX_RNG_W-1:0] f_lo_s4;
  reg [PLX_RNG_W-1:0] f_hi_s4;
  reg [PLX_AGE_W-1:0] f_age_s4;
  reg f_age_close_s4;
  reg f_lazy_s4;
  reg f_valley_s4;
  reg [PLX_LVL_W-1:0] f_vlevel_s4;
  reg [PLX_CNT_W-1:0] f_rn_s4;
  reg [RSW_W-1:0] f_rsw_s4;
  reg [PLX_SWR_W-1:0] f_rswr_s4;
  reg [PLX_RNG_W-1:0] f_rlo_s4;
  reg [PLX_RNG_W-1:0] f_rhi_s4;
  reg [PLX_LVL_W-1:0] f_rq_s4;
  reg [PLX_RNG_W-1:0] f_rqr_s4;
  reg [PLX_PFLAGS_W-1:0] f_rflags_s4;

  always @(posedge clk) begin
    if (fin_s3) begin
      f_type_s4      <= fin_type_s3;
      f_trunc_s4     <= fin_trunc_s3;
      f_split_s4     <= e3_split;
      f_ext_neg_s4   <= fin_neg_s3;
      f_entry_s4     <= fin_entry_s3;
      f_id_s4        <= fin_id_s3;
      f_lo_s4        <= fin_lo_s3;
      f_hi_s4        <= fin_hi_s3;
      f_age_s4       <= e3_age;
      f_age_close_s4 <= (e3_age > {1'b0, cfg_gap_az});
      f_lazy_s4      <= fin_lazy_s3;
      f_valley_s4    <= e3_valley_next;
      f_vlevel_s4    <= e3_vlevel_next;
      f_rn_s4        <= fin_rn_s3;
      f_rsw_s4       <= fin_rsw_s3;
      f_rswr_s4      <= fin_rswr_s3;
      f_rlo_s4       <= fin_rlo_s3;
      f_rhi_s4       <= fin_rhi_s3;
      f_rq_s4        <= fin_rq_s3;
      f_rqr_s4       <= fin_rqr_s3;
      f_rflags_s4    <= fin_rflags_s3;
    end
  end

  reg [1:0] f_type_s5;
  reg f_trunc_s5;
  reg f_split_s5;
  reg f_ext_neg_s5;
  reg [PLX_ST_W-1:0] f_entry_s5;
  reg [PLX_ID_W-1:0] f_id_s5;
  reg [PLX_RNG_W-1:0] f_lo_s5;
  reg [PLX_RNG_W-1:0] f_hi_s5;
  reg [PLX_AGE_W-1:0] f_age_s5;
  reg f_age_close_s5;
  reg f_lazy_s5;
  reg f_valley_s5;
  reg [PLX_LVL_W-1:0] f_vlevel_s5;
  reg [PLX_CNT_W-1:0] f_rn_s5;
  reg [RSW_W-1:0] f_rsw_s5;
  reg [PLX_SWR_W-1:0] f_rswr_s5;
  reg [PLX_RNG_W-1:0] f_rlo_s5;
  reg [PLX_RNG_W-1:0] f_rhi_s5;
  reg [PLX_LVL_W-1:0] f_rq_s5;
  reg [PLX_RNG_W-1:0] f_rqr_s5;
  reg [PLX_PFLAGS_W-1:0] f_rflags_s5;

  always @(posedge clk) begin
    if (e_slot_s4[0]) begin
      f_type_s5      <= f_type_s4;
      f_trunc_s5     <= f_trunc_s4;
      f_split_s5     <= f_split_s4;
      f_ext_neg_s5   <= f_ext_neg_s4;
      f_entry_s5     <= f_entry_s4;
      f_id_s5        <= f_id_s4;
      f_lo_s5        <= f_lo_s4;
      f_hi_s5        <= f_hi_s4;
      f_age_s5       <= f_age_s4;
      f_age_close_s5 <= f_age_close_s4;
      f_lazy_s5      <= f_lazy_s4;
      f_valley_s5    <= f_valley_s4;
      f_vlevel_s5    <= f_vlevel_s4;
      f_rn_s5        <= f_rn_s4;
      f_rsw_s5       <= f_rsw_s4;
      f_rswr_s5      <= f_rswr_s4;
      f_rlo_s5       <= f_rlo_s4;
      f_rhi_s5       <= f_rhi_s4;
      f_rq_s5        <= f_rq_s4;
      f_rqr_s5       <= f_rqr_s4;
      f_rflags_s5    <= f_rflags_s4;
    end
  end

  // ===========================================================================
  // A5: azimuth sums
  // ===========================================================================
  reg  [PLX_SWA_W-1:0] e_swa_acc_q;
  wire [PLX_SWA_W-1:0] mem_term;
  wire [PLX_SWA_W-1:0] ext_term;
  wire [PLX_SWA_W-1:0] mem_p_ext;
  wire [PLX_SWA_W-1:0] ext_p_ext;

  assign mem_p_ext = mem_p[PLX_SWA_W-1:0];
  assign ext_p_ext = {{(PLX_SWA_W - EXT_P_W) {1'b0}}, ext_p};
  assign mem_term  = e_mem_s5[0] ? (~mem_p_ext + 1'b1) : mem_p_ext;
  assign ext_term  = f_ext_neg_s5 ? (~ext_p_ext + 1'b1) : ext_p_ext;

  always @(posedge clk) begin
    if (e_mem_s5[2]) begin
      if (e_mem_s5[1]) begin
        e_swa_acc_q <= e_swa_s5;
      end else begin
        e_swa_acc_q <= e_swa_acc_q + e_swa_s5 + mem_term;
      end
    end
  end

  // A component's last member has been summed by the time its finish gets here.
  reg [4:0] e_slot_s6;
  reg [PLX_ID_W-1:0] e_cls_id_s6;
  reg [PLX_PFLAGS_W-1:0] e_cls_flags_s6;
  reg [PLX_ID_W-1:0] e_free_id_s6;
  reg [PLX_RNG_W-1:0] e_bpos_s6;
  reg e_bkind_s6;
  reg [PLX_SWA_W-1:0] f_swa_s6;
  reg [1:0] f_type_s6;
  reg f_trunc_s6;
  reg f_split_s6;
  // The SWA field of the snapshot is empty, the sum follows in f_swa_s6.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PLX_ST_W-1:0] f_entry_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [PLX_ID_W-1:0] f_id_s6;
  reg [PLX_RNG_W-1:0] f_lo_s6;
  reg [PLX_RNG_W-1:0] f_hi_s6;
  reg [PLX_AGE_W-1:0] f_age_s6;
  reg f_age_close_s6;
  reg f_lazy_s6;
  reg f_valley_s6;
  reg [PLX_LVL_W-1:0] f_vlevel_s6;
  reg [PLX_CNT_W-1:0] f_rn_s6;
  reg [RSW_W-1:0] f_rsw_s6;
  reg [PLX_SWR_W-1:0] f_rswr_s6;
  reg [PLX_RNG_W-1:0] f_rlo_s6;
  reg [PLX_RNG_W-1:0] f_rhi_s6;
  reg [PLX_LVL_W-1:0] f_rq_s6;
  reg [PLX_RNG_W-1:0] f_rqr_s6;
  reg [PLX_PFLAGS_W-1:0] f_rflags_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_slot_s6 <= 5'd0;
    end else begin
      e_slot_s6 <= e_slot_s5;
    end
  end

  always @(posedge clk) begin
    e_cls_id_s6    <= e_cls_id_s5;
    e_cls_flags_s6 <= e_cls_flags_s5;
    e_free_id_s6   <= e_free_id_s5;
    e_bpos_s6      <= e_bpos_s5;
    e_bkind_s6     <= e_bkind_s5;
    if (e_slot_s5[0]) begin
      f_swa_s6       <= f_split_s5 ? e_swa_acc_q : e_swa_acc_q + ext_term;
      f_type_s6      <= f_type_s5;
      f_trunc_s6     <= f_trunc_s5;
      f_split_s6     <= f_split_s5;
      f_entry_s6     <= f_entry_s5;
      f_id_s6        <= f_id_s5;
      f_lo_s6        <= f_lo_s5;
      f_hi_s6        <= f_hi_s5;
      f_age_s6       <= f_age_s5;
      f_age_close_s6 <= f_age_close_s5;
      f_lazy_s6      <= f_lazy_s5;
      f_valley_s6    <= f_valley_s5;
      f_vlevel_s6    <= f_vlevel_s5;
      f_rn_s6        <= f_rn_s5;
      f_rsw_s6       <= f_rsw_s5;
      f_rswr_s6      <= f_rswr_s5;
      f_rlo_s6       <= f_rlo_s5;
      f_rhi_s6       <= f_rhi_s5;
      f_rq_s6        <= f_rq_s5;
      f_rqr_s6       <= f_rqr_s5;
      f_rflags_s6    <= f_rflags_s5;
    end
  end

  // ===========================================================================
  // A6: entries
  // ===========================================================================
  wire [PLX_CNT_W-1:0] o_n;
  wire [PLX_SW_W-1:0] o_sw;
  wire [PLX_SWR_W-1:0] o_swr;
  wire [PLX_RNG_W-1:0] o_rmin;
  wire [PLX_RNG_W-1:0] o_rmax;
  wire [PLX_SEQ_W-1:0] o_first;
  wire [PLX_AZ_W-1:0] o_azf;
  wire [PLX_LVL_W-1:0] o_peak;
  wire [PLX_RNG_W-1:0] o_pr;
  wire [PLX_AZ_W-1:0] o_paz;
  wire [PLX_TIME_W-1:0] o_ptime;
  wire [PLX_PFLAGS_W-1:0] o_flags;

  assign o_n     = f_entry_s6[PLX_ST_N_LSB+:PLX_CNT_W];
  assign o_sw    = f_entry_s6[PLX_ST_SW_LSB+:PLX_SW_W];
  assign o_swr   = f_entry_s6[PLX_ST_SWR_LSB+:PLX_SWR_W];
  assign o_rmin  = f_entry_s6[PLX_ST_RMIN_LSB+:PLX_RNG_W];
  assign o_rmax  = f_entry_s6[PLX_ST_RMAX_LSB+:PLX_RNG_W];
  assign o_first = f_entry_s6[PLX_ST_FIRST_LSB+:PLX_SEQ_W];
  assign o_azf   = f_entry_s6[PLX_ST_AZ_FIRST_LSB+:PLX_AZ_W];
  assign o_peak  = f_entry_s6[PLX_ST_PEAK_LSB+:PLX_LVL_W];
  assign o_pr    = f_entry_s6[PLX_ST_PEAK_R_LSB+:PLX_RNG_W];
  assign o_paz   = f_entry_s6[PLX_ST_PEAK_AZ_LSB+:PLX_AZ_W];
  assign o_ptime = f_entry_s6[PLX_ST_TIME_LSB+:PLX_TIME_W];
  assign o_flags = f_entry_s6[PLX_ST_FLAGS_LSB+:PLX_PFLAGS_W];

  wire [PLX_PFLAGS_W-1:0] flag_split;
  wire [PLX_PFLAGS_W-1:0] flag_trunc;
  wire [PLX_PFLAGS_W-1:0] flag_inc;
  wire q_higher;
  wire [PLX_ST_W-1:0] new_entry;
  wire [PLX_ST_W-1:0] ext_entry;
  wire [PLX_ST_W-1:0] split_entry;

  assign flag_split = {{(PLX_PFLAGS_W - 1) {1'b0}}, 1'b1} << PLX_PF_SPLIT;
  assign flag_trunc = {{(PLX_PFLAGS_W - 1) {1'b0}}, 1'b1} << PLX_PF_TRUNCATED;
  assign flag_inc = {{(PLX_PFLAGS_W - 1) {1'b0}}, 1'b1} << PLX_PF_INCOMPLETE;
  assign q_higher = (f_rq_s6 > o_peak);

  // a plot started by the runs
  assign new_entry = {
    f_rflags_s6 | (f_trunc_s6 ? flag_trunc : {PLX_PFLAGS_W{1'b0}}) |
        (f_split_s6 ? flag_split : {PLX_PFLAGS_W{1'b0}}),
    {PLX_LVL_W{1'b0}},
    1'b0,
    sw_time,
    sw_az,
    f_rqr_s6,
    f_rq_s6,
    sw_az,
    sw_seq,
    sw_az,
    sw_seq,
    f_rhi_s6,
    f_rlo_s6,
    {PLX_SWA_W{1'b0}},
    f_rswr_s6,
    {{(PLX_SW_W - RSW_W) {1'b0}}, f_rsw_s6},
    f_rn_s6
  };

  // the merged plot extended by the runs
  assign ext_entry = {
    o_flags | f_rflags_s6 | (f_trunc_s6 ? flag_trunc : {PLX_PFLAGS_W{1'b0}}),
    f_vlevel_s6,
    f_valley_s6,
    q_higher ? sw_time : o_ptime,
    q_higher ? sw_az : o_paz,
    q_higher ? f_rqr_s6 : o_pr,
    q_higher ? f_rq_s6 : o_peak,
    sw_az,
    sw_seq,
    o_azf,
    o_first,
    (f_rhi_s6 > o_rmax) ? f_rhi_s6 : o_rmax,
    (f_rlo_s6 < o_rmin) ? f_rlo_s6 : o_rmin,
    f_swa_s6,
    o_swr + f_rswr_s6,
    o_sw + {{(PLX_SW_W - RSW_W) {1'b0}}, f_rsw_s6},
    o_n + f_rn_s6
  };

  // the merged plot as it closes by an azimuth split
  assign split_entry = {
    o_flags | flag_split | (f_trunc_s6 ? flag_trunc : {PLX_PFLAGS_W{1'b0}}),
    f_entry_s6[PLX_ST_SWA_LSB+PLX_SWA_W+:PLX_ST_W-PLX_ST_SWA_LSB-PLX_SWA_W-PLX_PFLAGS_W],
    f_swa_s6,
    f_entry_s6[PLX_ST_SWA_LSB-1:0]
  };

  // ===========================================================================
  // A6: actions
  // ===========================================================================
  reg e_split_hold_q;
  reg e_tail_q;
  wire s6_bnd;
  wire s6_end;
  wire s6_cls;
  wire s6_free;
  wire s6_fin;
  wire fin_age;
  wire fin_new;
  wire fin_ext;
  wire age_close;
  wire full;
  wire split_close;
  wire alloc_now;
  wire emit;
  wire [HELD_W-1:0] emit_entry;
  wire [PLX_ID_W-1:0] emit_id;

  assign s6_bnd = e_slot_s6[4];
  assign s6_end = e_slot_s6[3];
  assign s6_cls = e_slot_s6[2];
  assign s6_free = e_slot_s6[1];
  assign s6_fin = e_slot_s6[0];
  assign fin_age = s6_fin && (f_type_s6 == FIN_AGE);
  assign fin_new = s6_fin && (f_type_s6 == FIN_NEW);
  assign fin_ext = s6_fin && (f_type_s6 == FIN_EXT);
  assign age_close = fin_age && f_age_close_s6;
  assign full = (open_cnt >= OPEN_MAX);

  // A split plot closes in its finish cycle and its successor takes an id
  // in the empty slot after it. A split close dropped at a full queue thus
  // returns its id before the allocation, which the id budget needs when
  // PLOT_MAX plots are open and the queue is full.
  assign split_close = fin_ext && f_split_s6;
  assign alloc_now = (fin_new && !full) || e_split_hold_q;
  assign emit = (fin_age && !f_age_close_s6) || (fin_new && !full) || fin_ext;
  assign emit_id = fin_new ? id_alloc_id : f_id_s6;

  // The successor's id replaces that of the split plot in the held entry.
  assign emit_entry = fin_age ?
      {f_lazy_s6, o_first, f_age_s6, f_hi_s6, f_lo_s6, f_id_s6} :
      {1'b0, (fin_new || f_split_s6) ? sw_seq : o_first,
       {PLX_AGE_W{1'b0}}, f_rhi_s6, f_rlo_s6, emit_id};

  // store port, ahead of the pass reads
  assign st_busy = (s6_fin && !fin_age) || e_split_hold_q;
  assign st_wr = alloc_now || fin_ext;
  assign st_wr_id = alloc_now ? id_alloc_id : f_id_s6;
  assign st_wr_data = split_close ? split_entry : (fin_ext ? ext_entry : new_entry);
  assign id_alloc = alloc_now;

  // at most one close per cycle
  assign close_req = s6_cls || age_close || split_close;
  assign close_id = s6_cls ? e_cls_id_s6 : f_id_s6;
  assign close_flags = s6_cls ? e_cls_flags_s6 :
                       split_close ? flag_split :
                       (f_lazy_s6 ? flag_inc : {PLX_PFLAGS_W{1'b0}});

  assign free_valid = s6_free;
  assign free_id = e_free_id_s6;
  assign new_plot = alloc_now;

  // The open count dips for the cycle between a split close and its successor.
  assign closed = s6_cls || age_close || (fin_ext && f_split_s6);
  assign plot_full = fin_new && full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_split_hold_q <= 1'b0;
      e_tail_q       <= 1'b0;
    end else begin
      e_split_hold_q <= split_close;
      e_tail_q       <= s6_end;
    end
  end

  // ---------------------------------------------------------------------------
  // New list and boundary groups
  // ---------------------------------------------------------------------------
  // An entry is held until the next one shows whether the boundary group
  // above it has a plot on its other side. A group keeps its lowest boundary.
  reg e_held_q;
  reg [HELD_W-1:0] e_held_entry_q;
  wire [HELD_W-1:0] held_entry;
  reg e_grp_q;
  reg e_grp_below_q;
  reg [PLX_RNG_W-1:0] e_grp_pos_q;
  reg e_grp_kind_q;
  wire keep;
  wire grp_open;

  assign keep = emit && e_grp_q && e_grp_below_q;
  assign grp_open = e_grp_q && !emit;

  assign list_wr = (emit || e_tail_q) && e_held_q;
  assign held_entry = e_split_hold_q ?
      {e_held_entry_q[HELD_W-1:PLX_ID_W], id_alloc_id} : e_held_entry_q;
  assign list_wr_data = {
    keep ? e_grp_pos_q : {PLX_RNG_W{1'b0}}, keep ? e_grp_kind_q : 1'b0, keep, held_entry
  };
  assign bq_wr = keep && e_held_q;
  assign bq_wr_data = {e_grp_kind_q, e_grp_pos_q};
  assign pass_done = e_tail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_held_q      <= 1'b0;
      e_grp_q       <= 1'b0;
      e_grp_below_q <= 1'b0;
      e_grp_pos_q   <= {PLX_RNG_W{1'b0}};
      e_grp_kind_q  <= 1'b0;
    end else if (pass_start || e_tail_q) begin
      e_held_q <= 1'b0;
      e_grp_q  <= 1'b0;
    end else begin
      if (emit) begin
        e_held_q <= 1'b1;
      end
      if (s6_bnd && !grp_open) begin
        e_grp_q       <= 1'b1;
        e_grp_below_q <= e_held_q || emit;
        e_grp_pos_q   <= e_bpos_s6;
        e_grp_kind_q  <= e_bkind_s6;
      end else if (emit) begin
        e_grp_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      e_held_entry_q <= emit_entry;
    end else if (e_split_hold_q) begin
      e_held_entry_q <= held_entry;
    end
  end

endmodule
