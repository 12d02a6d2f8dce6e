// Four-phase level handshake from tck to clk
//
// The tck side launches a request on the falling edge of tck, as IEEE 1149.1
// updates, and the clk side executes it once on the rising synchronized level.
// The answer word and a stale flag that rst_n sets settle one clk cycle before
// the acknowledge rises, and the flag crosses through its own synchronizer.
// A request already high when rst_n is released is acknowledged as RSP_STALE
// and never executed.
module uvl_handshake #(
    parameter int unsigned                 REQ_WIDTH = 1,
    parameter int unsigned                 RSP_WIDTH = 1,
    parameter int unsigned                 STAGES    = 2,
    parameter logic        [RSP_WIDTH-1:0] RSP_STALE = '0
) (
    input  logic                 tck,
    input  logic                 trst_n,
    input  logic                 tck_req_valid,
    input  logic [REQ_WIDTH-1:0] tck_req_data,
    output logic                 tck_busy,
    output logic                 tck_rsp_valid,
    output logic [RSP_WIDTH-1:0] tck_rsp_data,

    input  logic                 clk,
    input  logic                 rst_n,
    output logic                 clk_req_valid,
    output logic [REQ_WIDTH-1:0] clk_req_data,
    input  logic                 clk_rsp_valid,
    input  logic [RSP_WIDTH-1:0] clk_rsp_data
);

  // tck side
  logic [     STAGES:0] tck_ready_q;
  logic                 tck_ready;
  logic                 tck_pending_q;
  logic [REQ_WIDTH-1:0] tck_pending_data_q;
  logic                 tck_clk_req_level_q;
  logic [REQ_WIDTH-1:0] tck_clk_req_data_q;
  logic                 clk_tck_ack_level_sync;
  logic                 clk_tck_rsp_stale_sync;
  logic                 tck_req_accept;
  logic                 tck_req_raise;
  logic                 tck_ack_seen;
  logic                 tck_rsp_valid_q;
  logic [RSP_WIDTH-1:0] tck_rsp_data_q;
  logic                 tck_rsp_stale_q;

  // clk side
  logic                 clk_tck_req_level_sync;
  logic                 clk_req_seen_q;
  logic                 clk_req_seen_d;
  logic                 clk_exec_q;
  logic                 clk_exec_d;
  logic                 clk_tck_ack_level_q;
  logic                 clk_tck_ack_level_d;
  logic                 clk_rsp_load;
  logic [RSP_WIDTH-1:0] clk_tck_rsp_data_q;
  logic                 clk_tck_rsp_stale_q;

  // tck request path
  assign tck_ready      = tck_ready_q[STAGES];
  assign tck_busy       = tck_pending_q | tck_clk_req_level_q;
  assign tck_req_accept = tck_req_valid & ~tck_busy;
  assign tck_req_raise  = (tck_pending_q | tck_req_accept) & tck_ready & ~clk_tck_ack_level_sync;
  assign tck_ack_seen   = tck_clk_req_level_q & clk_tck_ack_level_sync;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tck_ready_q <= '0;
    end else if (!tck_ready) begin
      tck_ready_q <= {tck_ready_q[STAGES-1:0], 1'b1};
    end
  end

  // Request launch on the falling edge
  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tck_pending_q <= 1'b0;
    end else if (tck_req_accept || tck_req_raise) begin
      tck_pending_q <= !tck_req_raise;
    end
  end

  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tck_pending_data_q <= '0;
    end else if (tck_req_accept) begin
      tck_pending_data_q <= tck_req_data;
    end
  end

  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tck_clk_req_level_q <= 1'b0;
    end else if (tck_req_raise || tck_ack_seen) begin
      tck_clk_req_level_q <= tck_req_raise;
    end
  end

  // The crossing data word has no reset. Clearing it on trst_n could change it
  // while the clk side samples a request that trst_n has just cut short.
  always_ff @(negedge tck) begin
    if (tck_req_raise) begin
      tck_clk_req_data_q <= tck_pending_q ? tck_pending_data_q : tck_req_data;
    end
  end

  uvl_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_ack_sync (
      .clk     (tck),
      .rst_n   (trst_n),
      .async_in(clk_tck_ack_level_q),
      .sync_out(clk_tck_ack_level_sync)
  );

  // rst_n sets the stale flag asynchronously, so it reaches tck through a
  // synchronizer of its own. It resets to stale, which no answer can take
  // before the acknowledge synchronizer has filled.
  uvl_sync #(
      .WIDTH      (1),
      .STAGES     (STAGES),
      .RESET_VALUE(1'b1)
  ) u_stale_sync (
      .clk     (tck),
      .rst_n   (trst_n),
      .async_in(clk_tck_rsp_stale_q),
      .sync_out(clk_tck_rsp_stale_sync)
  );

  // tck response, taken on the falling edge with the acknowledge
  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tck_rsp_valid_q <= 1'b0;
    end else begin
      tck_rsp_valid_q <= tck_ack_seen;
    end
  end

  // A synchronized stale flag that still shows 0 after rst_n has set it goes
  // with a word that rst_n did not touch, so the answer is either the whole
  // word of the access or RSP_STALE.
  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tck_rsp_data_q  <= '0;
      tck_rsp_stale_q <= 1'b0;
    end else if (tck_ack_seen) begin
      tck_rsp_data_q  <= clk_tck_rsp_data_q;
      tck_rsp_stale_q <= clk_tck_rsp_stale_sync;
    end
  end

  assign tck_rsp_valid = tck_rsp_valid_q;
  assign tck_rsp_data  = tck_rsp_stale_q ? RSP_STALE : tck_rsp_data_q;

  // clk request detection
  // The request synchronizer has no reset and keeps sampling through rst_n, so
  // at the first edge after reset it shows the request level as it stood when
  // rst_n was released, whatever its state before.
  uvl_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_req_sync (
      .clk     (clk),
      .rst_n   (1'b1),
      .async_in(tck_clk_req_level_q),
      .sync_out(clk_tck_req_level_sync)
  );

  // The edge detector resets to seen. A request already high when rst_n was
  // released is then acknowledged without a clk_req_valid pulse, so it is never
  // executed twice. While an access executes the detector holds, so a request
  // that trst_n cut short and the tck side raised again waits for the answer of
  // the first.
  assign clk_req_seen_d = !clk_exec_q ? clk_tck_req_level_sync : clk_req_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_req_seen_q <= 1'b1;
    end else begin
      clk_req_seen_q <= clk_req_seen_d;
    end
  end

  assign clk_req_valid = ~clk_exec_q & clk_tck_req_level_sync & ~clk_req_seen_q;
  assign clk_exec_d    = (clk_exec_q | clk_req_valid) & ~clk_rsp_valid;
  assign clk_req_data  = tck_clk_req_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_exec_q <= 1'b0;
    end else begin
      clk_exec_q <= clk_exec_d;
    end
  end

  // clk acknowledge
  // The acknowledge rises one cycle after the answer is loaded, not with it.
  // Both synchronizers on the tck side then see the stale flag settled before
  // the acknowledge, whichever way their first stages resolve.
  assign clk_tck_ack_level_d = clk_tck_req_level_sync & clk_req_seen_d & ~clk_exec_d
      & ~clk_rsp_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_tck_ack_level_q <= 1'b0;
    end else begin
      clk_tck_ack_level_q <= clk_tck_ack_level_d;
    end
  end

  // clk answer
  // The answer word has no reset, for the same reason as the request word. A
  // request acknowledged without execution leaves it alone and is answered
  // through the stale flag.
  assign clk_rsp_load = clk_rsp_valid && (clk_exec_q || clk_req_valid);

  always_ff @(posedge clk) begin
    if (clk_rsp_load) begin
      clk_tck_rsp_data_q <= clk_rsp_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_tck_rsp_stale_q <= 1'b1;
    end else if (clk_rsp_load) begin
      clk_tck_rsp_stale_q <= 1'b0;
    end
  end

endmodule
