// =============================================================================
// pk_exc.v : excision greater-of threshold loop
// =============================================================================

module pk_exc #(
    parameter WIN_MAX = 48
) (
    clk,
    rst_n,
    csr_exc_c0_full,
    csr_exc_gamma_full,
    csr_exc_c0_edge,
    csr_exc_gamma_edge,
    rank_walk_first,
    rank_cut_first,
    rank_lead_use,
    rank_lag_use,
    rank_lead_level,
    rank_lead_valid,
    rank_lag_level,
    rank_lag_valid,
    exc_valid,
    exc_threshold,
    exc_kept
);

  // Each module reads only a few of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Sizes and schedule
  // ---------------------------------------------------------------------------
  localparam K_MAX = WIN_MAX / 2;
  localparam COUNT_W = $clog2(K_MAX + 1);
  localparam MEAN_W = PK_SUM1_W + PK_RECIP_W - PK_RECIP_FRAC;
  localparam BOUND_W = MEAN_W + 1;

  // Slot r compares against V(r-1) in cycle 0 and writes V(r) in cycle
  // AT_STATE, so the loop closes PK_SLOT - AT_STATE - 1 cycles early.
  localparam AT_STATE = 5;
  localparam AT_OUT = AT_STATE + 1;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire [PK_LVL_W-1:0] csr_exc_c0_full;
  input wire [PK_LVL_W-1:0] csr_exc_gamma_full;
  input wire [PK_LVL_W-1:0] csr_exc_c0_edge;
  input wire [PK_LVL_W-1:0] csr_exc_gamma_edge;

  input wire rank_walk_first;
  input wire rank_cut_first;
  input wire rank_lead_use;
  input wire rank_lag_use;
  input wire [K_MAX*PK_LVL_W-1:0] rank_lead_level;
  input wire [K_MAX-1:0] rank_lead_valid;
  input wire [K_MAX*PK_LVL_W-1:0] rank_lag_level;
  input wire [K_MAX-1:0] rank_lag_valid;

  output reg exc_valid;
  output reg [PK_LVL_W-1:0] exc_threshold;
  output reg [PK_DEPTH_W-1:0] exc_kept;

  // ---------------------------------------------------------------------------
  // Slot strobes and slot context
  // ---------------------------------------------------------------------------
  reg [AT_OUT:1] exc_first_q;
  reg            exc_lead_use_q;
  reg            exc_lag_use_q;
  reg            exc_row_full_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exc_first_q <= {AT_OUT{1'b0}};
    end else begin
      exc_first_q <= {exc_first_q[AT_OUT-1:1], rank_walk_first};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exc_lead_use_q <= 1'b0;
      exc_lag_use_q  <= 1'b0;
      exc_row_full_q <= 1'b0;
    end else if (rank_walk_first) begin
      exc_lead_use_q <= rank_lead_use;
      exc_lag_use_q  <= rank_lag_use;
      exc_row_full_q <= rank_lead_use & rank_lag_use;
    end
  end

  // ---------------------------------------------------------------------------
  // Loop state
  // ---------------------------------------------------------------------------
  reg  [    MEAN_W-1:0] exc_mean_q;
  reg                   exc_off_q;
  reg                   exc_update_q;
  reg  [PK_DEPTH_W-1:0] exc_kept_q;

  wire [  PK_LVL_W-1:0] bound_c0;
  wire [   BOUND_W-1:0] bound;
  wire                  keep_all;

  assign bound_c0 = (rank_lead_use & rank_lag_use) ? csr_exc_c0_full : csr_exc_c0_edge;
  assign bound = {1'b0, exc_mean_q} + {{(BOUND_W - PK_LVL_W) {1'b0}}, bound_c0};
  assign keep_all = rank_cut_first | exc_off_q;

  // ---------------------------------------------------------------------------
  // Subwindows
  // ---------------------------------------------------------------------------
  wire [COUNT_W-1:0] lead_count;
  wire [ MEAN_W-1:0] lead_mean;
  wire [COUNT_W-1:0] lag_count;
  wire [ MEAN_W-1:0] lag_mean;

  pk_exc_sub #(
      .K_MAX  (K_MAX),
      .BOUND_W(BOUND_W),
      .COUNT_W(COUNT_W),
      .MEAN_W (MEAN_W)
  ) u_lead (
      .clk         (clk),
      .rst_n       (rst_n),
      .sub_level   (rank_lead_level),
      .sub_valid   (rank_lead_valid),
      .sub_bound   (bound),
      .sub_keep_all(keep_all),
      .sub_count   (lead_count),
      .sub_mean    (lead_mean)
  );

  pk_exc_sub #(
      .K_MAX  (K_MAX),
      .BOUND_W(BOUND_W),
      .COUNT_W(COUNT_W),
      .MEAN_W (MEAN_W)
  ) u_lag (
      .clk         (clk),
      .rst_n       (rst_n),
      .sub_level   (rank_lag_level),
      .sub_valid   (rank_lag_valid),
      .sub_bound   (bound),
      .sub_keep_all(keep_all),
      .sub_count   (lag_count),
      .sub_mean    (lag_mean)
  );

  // ---------------------------------------------------------------------------
  // Greater mean and state update
  // ---------------------------------------------------------------------------
  wire                  lead_empty;
  wire                  lag_empty;
  wire                  excised;
  wire [    MEAN_W-1:0] greater_mean;
  wire [PK_DEPTH_W-1:0] kept;

  assign lead_empty = exc_lead_use_q & (lead_count == {COUNT_W{1'b0}});
  assign lag_empty = exc_lag_use_q & (lag_count == {COUNT_W{1'b0}});
  assign excised = lead_empty | lag_empty;

  assign greater_mean = !exc_lag_use_q ? lead_mean :
                        !exc_lead_use_q ? lag_mean :
                        (lead_mean > lag_mean) ? lead_mean : lag_mean;

  assign kept = (exc_lead_use_q ? {{(PK_DEPTH_W - COUNT_W) {1'b0}}, lead_count} : {PK_DEPTH_W{1'b0}}) +
      (exc_lag_use_q ? {{(PK_DEPTH_W - COUNT_W) {1'b0}}, lag_count} : {PK_DEPTH_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exc_mean_q   <= {MEAN_W{1'b0}};
      exc_off_q    <= 1'b0;
      exc_update_q <= 1'b0;
      exc_kept_q   <= {PK_DEPTH_W{1'b0}};
    end else if (exc_first_q[AT_STATE]) begin
      if (!excised) begin
        exc_mean_q <= greater_mean;
      end
      exc_off_q    <= excised;
      exc_update_q <= ~excised;
      exc_kept_q   <= kept;
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold and outputs
  // ---------------------------------------------------------------------------
  wire [PK_LVL_W-1:0] gamma;
  wire [MEAN_W:0] threshold_sum;

  assign gamma = exc_row_full_q ? csr_exc_gamma_full : csr_exc_gamma_edge;
  assign threshold_sum = {1'b0, exc_mean_q} + {{(MEAN_W + 1 - PK_LVL_W) {1'b0}}, gamma};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exc_valid <= 1'b0;
    end else begin
      exc_valid <= exc_first_q[AT_OUT];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exc_threshold <= {PK_LVL_W{1'b0}};
      exc_kept      <= {PK_DEPTH_W{1'b0}};
    end else if (exc_first_q[AT_OUT]) begin
      if (exc_update_q) begin
        exc_threshold <= (|threshold_sum[MEAN_W:PK_LVL_W]) ? PK_LVL_MAX : threshold_sum[PK_LVL_W-1:0];
      end
      exc_kept <= exc_kept_q;
    end
  end

endmodule
