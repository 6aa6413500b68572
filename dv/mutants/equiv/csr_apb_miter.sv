// =============================================================================
// csr_apb_miter.sv : register decode and read path against a mutant copy
// =============================================================================

module csr_apb_miter (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [1:0] commit_state,
    input logic commit_busy,
    input logic commit_busy_nx,
    input logic csr_enable,
    input logic csr_hold,
    input logic [12:0] csr_len,
    input logic [2:0] sh_mode,
    input logic sh_dir,
    input logic [2:0] sh_g,
    input logic [5:0] sh_n,
    input logic [5:0] sh_p,
    input logic [5:0] sh_kos,
    input logic [4:0] sh_m,
    input logic [1:0] sh_cmap_mode,
    input logic [2:0] csr_mode,
    input logic csr_dir,
    input logic [2:0] csr_g,
    input logic [5:0] csr_n,
    input logic [5:0] csr_p,
    input logic [5:0] csr_kos,
    input logic [1:0] csr_cmap_mode,
    input logic [4:0] csr_ing_m,
    input logic [191:0] sh_scalars,
    input logic [6:0] irq_status,
    input logic [6:0] irq_enable,
    input logic [31:0] cnt_groups,
    input logic [31:0] cnt_overrun,
    input logic [31:0] cnt_proto,
    input logic [31:0] cnt_length,
    input logic [31:0] cnt_rpt_drop,
    input logic [31:0] cnt_sum_lost,
    input logic [31:0] cnt_sweeps,
    input logic [19:0] tab_rd_cen_full,
    input logic [19:0] tab_rd_thr_full,
    input logic [19:0] tab_rd_cen_edge,
    input logic [19:0] tab_rd_thr_edge,
    input logic [3:0] ing_bank_state,
    input logic win_idle,
    input logic rpt_held,
    input logic [31:0] rpt_hist_data,
    input logic [15:0] rpt_sum_seq,
    input logic [63:0] rpt_sum_time,
    input logic [15:0] rpt_sum_azim,
    input logic [12:0] rpt_sum_cells,
    input logic [12:0] rpt_sum_dets,
    input logic [15:0] rpt_sum_drops,
    input logic [15:0] rpt_sum_flags
);

  logic [31:0] gold_prdata;
  logic [31:0] gate_prdata;
  logic gold_pready;
  logic gate_pready;
  logic gold_pslverr;
  logic gate_pslverr;
  logic gold_wr_ctrl;
  logic gate_wr_ctrl;
  logic gold_wr_det_cfg;
  logic gate_wr_det_cfg;
  logic gold_wr_integ;
  logic gate_wr_integ;
  logic gold_wr_len_reg;
  logic gate_wr_len_reg;
  logic gold_wr_irq_status;
  logic gate_wr_irq_status;
  logic gold_wr_irq_enable;
  logic gate_wr_irq_enable;
  logic gold_wr_scalar;
  logic gate_wr_scalar;
  logic [3:0] gold_apb_scalar;
  logic [3:0] gate_apb_scalar;
  logic gold_tab_wr_en;
  logic gate_tab_wr_en;
  logic [1:0] gold_tab_wr_sel;
  logic [1:0] gate_tab_wr_sel;
  logic [5:0] gold_tab_index;
  logic [5:0] gate_tab_index;
  logic [5:0] gold_csr_hist_bin;
  logic [5:0] gate_csr_hist_bin;

  pk_csr_apb #(
      .WIN_MAX  (48),
      .BUF_DEPTH(4096),
      .L_MIN    (64)
  ) u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(gold_prdata),
      .pready(gold_pready),
      .pslverr(gold_pslverr),
      .wr_ctrl(gold_wr_ctrl),
      .wr_det_cfg(gold_wr_det_cfg),
      .wr_integ(gold_wr_integ),
      .wr_len_reg(gold_wr_len_reg),
      .wr_irq_status(gold_wr_irq_status),
      .wr_irq_enable(gold_wr_irq_enable),
      .wr_scalar(gold_wr_scalar),
      .apb_scalar(gold_apb_scalar),
      .tab_wr_en(gold_tab_wr_en),
      .tab_wr_sel(gold_tab_wr_sel),
      .tab_index(gold_tab_index),
      .csr_hist_bin(gold_csr_hist_bin),
      .commit_state(commit_state),
      .commit_busy(commit_busy),
      .commit_busy_nx(commit_busy_nx),
      .csr_enable(csr_enable),
      .csr_hold(csr_hold),
      .csr_len(csr_len),
      .sh_mode(sh_mode),
      .sh_dir(sh_dir),
      .sh_g(sh_g),
      .sh_n(sh_n),
      .sh_p(sh_p),
      .sh_kos(sh_kos),
      .sh_m(sh_m),
      .sh_cmap_mode(sh_cmap_mode),
      .csr_mode(csr_mode),
      .csr_dir(csr_dir),
      .csr_g(csr_g),
      .csr_n(csr_n),
      .csr_p(csr_p),
      .csr_kos(csr_kos),
      .csr_cmap_mode(csr_cmap_mode),
      .csr_ing_m(csr_ing_m),
      .sh_scalars(sh_scalars),
      .irq_status(irq_status),
      .irq_enable(irq_enable),
      .cnt_groups(cnt_groups),
      .cnt_overrun(cnt_overrun),
      .cnt_proto(cnt_proto),
      .cnt_length(cnt_length),
      .cnt_rpt_drop(cnt_rpt_drop),
      .cnt_sum_lost(cnt_sum_lost),
      .cnt_sweeps(cnt_sweeps),
      .tab_rd_cen_full(tab_rd_cen_full),
      .tab_rd_thr_full(tab_rd_thr_full),
      .tab_rd_cen_edge(tab_rd_cen_edge),
      .tab_rd_thr_edge(tab_rd_thr_edge),
      .ing_bank_state(ing_bank_state),
      .win_idle(win_idle),
      .rpt_held(rpt_held),
      .rpt_hist_data(rpt_hist_data),
      .rpt_sum_seq(rpt_sum_seq),
      .rpt_sum_time(rpt_sum_time),
      .rpt_sum_azim(rpt_sum_azim),
      .rpt_sum_cells(rpt_sum_cells),
      .rpt_sum_dets(rpt_sum_dets),
      .rpt_sum_drops(rpt_sum_drops),
      .rpt_sum_flags(rpt_sum_flags)
  );

  pk_csr_apb_gate #(
      .WIN_MAX  (48),
      .BUF_DEPTH(4096),
      .L_MIN    (64)
  ) u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(gate_prdata),
      .pready(gate_pready),
      .pslverr(gate_pslverr),
      .wr_ctrl(gate_wr_ctrl),
      .wr_det_cfg(gate_wr_det_cfg),
      .wr_integ(gate_wr_integ),
      .wr_len_reg(gate_wr_len_reg),
      .wr_irq_status(gate_wr_irq_status),
      .wr_irq_enable(gate_wr_irq_enable),
      .wr_scalar(gate_wr_scalar),
      .apb_scalar(gate_apb_scalar),
      .tab_wr_en(gate_tab_wr_en),
      .tab_wr_sel(gate_tab_wr_sel),
      .tab_index(gate_tab_index),
      .csr_hist_bin(gate_csr_hist_bin),
      .commit_state(commit_state),
      .commit_busy(commit_busy),
      .commit_busy_nx(commit_busy_nx),
      .csr_enable(csr_enable),
      .csr_hold(csr_hold),
      .csr_len(csr_len),
      .sh_mode(sh_mode),
      .sh_dir(sh_dir),
      .sh_g(sh_g),
      .sh_n(sh_n),
      .sh_p(sh_p),
      .sh_kos(sh_kos),
      .sh_m(sh_m),
      .sh_cmap_mode(sh_cmap_mode),
      .csr_mode(csr_mode),
      .csr_dir(csr_dir),
      .csr_g(csr_g),
      .csr_n(csr_n),
      .csr_p(csr_p),
      .csr_kos(csr_kos),
      .csr_cmap_mode(csr_cmap_mode),
      .csr_ing_m(csr_ing_m),
      .sh_scalars(sh_scalars),
      .irq_status(irq_status),
      .irq_enable(irq_enable),
      .cnt_groups(cnt_groups),
      .cnt_overrun(cnt_overrun),
      .cnt_proto(cnt_proto),
      .cnt_length(cnt_length),
      .cnt_rpt_drop(cnt_rpt_drop),
      .cnt_sum_lost(cnt_sum_lost),
      .cnt_sweeps(cnt_sweeps),
      .tab_rd_cen_full(tab_rd_cen_full),
      .tab_rd_thr_full(tab_rd_thr_full),
      .tab_rd_cen_edge(tab_rd_cen_edge),
      .tab_rd_thr_edge(tab_rd_thr_edge),
      .ing_bank_state(ing_bank_state),
      .win_idle(win_idle),
      .rpt_held(rpt_held),
      .rpt_hist_data(rpt_hist_data),
      .rpt_sum_seq(rpt_sum_seq),
      .rpt_sum_time(rpt_sum_time),
      .rpt_sum_azim(rpt_sum_azim),
      .rpt_sum_cells(rpt_sum_cells),
      .rpt_sum_dets(rpt_sum_dets),
      .rpt_sum_drops(rpt_sum_drops),
      .rpt_sum_flags(rpt_sum_flags)
  );

  logic init_done = 1'b0;

  always_ff @(posedge clk) init_done <= 1'b1;

  always_comb begin
    if (!init_done) assume (!rst_n);
  end

  // Every input is free, so both copies must agree on every output, and the
  // registered outputs hold all of the module's state.
  always_comb begin
    if (init_done && rst_n) begin
      assert (gold_prdata == gate_prdata);
      assert (gold_pready == gate_pready);
      assert (gold_pslverr == gate_pslverr);
      assert (gold_wr_ctrl == gate_wr_ctrl);
      assert (gold_wr_det_cfg == gate_wr_det_cfg);
      assert (gold_wr_integ == gate_wr_integ);
      assert (gold_wr_len_reg == gate_wr_len_reg);
      assert (gold_wr_irq_status == gate_wr_irq_status);
      assert (gold_wr_irq_enable == gate_wr_irq_enable);
      assert (gold_wr_scalar == gate_wr_scalar);
      assert (gold_apb_scalar == gate_apb_scalar);
      assert (gold_tab_wr_en == gate_tab_wr_en);
      assert (gold_tab_wr_sel == gate_tab_wr_sel);
      assert (gold_tab_index == gate_tab_index);
      assert (gold_csr_hist_bin == gate_csr_hist_bin);
    end
  end

endmodule
