// Handshake proof wrapper, tck requester and clk register file model
module uvl_handshake_formal #(
    parameter int unsigned REQ_WIDTH = 2,
    parameter int unsigned RSP_WIDTH = REQ_WIDTH + 1
) (
    input logic                 clk,
    input logic                 tck,
    input logic                 init,
    input logic                 rst_free_n,
    input logic                 trst_free_n,
    input logic                 req_free,
    input logic [REQ_WIDTH-1:0] req_data_free,
    input logic                 rsp_wait_free
);

  localparam logic [RSP_WIDTH-1:0] RspStale = {1'b1, {REQ_WIDTH{1'b0}}};
  localparam int unsigned AgeW = 5;
  localparam logic [AgeW-1:0] AgeLimit = AgeW'(16);

  // Resets in step with their clocks, both asserted at the start
  logic rst_n;
  logic trst_n;

  always_ff @(posedge clk) begin
    rst_n <= rst_free_n;
  end

  always_ff @(posedge tck) begin
    trst_n <= trst_free_n;
  end

  always_comb begin
    if (init) begin
      assume (!rst_n && !trst_n);
    end
  end

  // TAP side: a request only while the handshake is not busy, launched on the
  // falling edge as Update-DR does. Update-DR comes at least two rising edges
  // after the Capture-DR that showed BUSY low (Capture-DR, Exit1-DR), and at
  // least seven rising edges after trst_n (two held in Test-Logic-Reset, then
  // Run-Test/Idle, Select-DR-Scan, Capture-DR, Exit1-DR and Update-DR).
  logic                 tck_req_valid_q;
  logic [REQ_WIDTH-1:0] tck_req_data_q;
  logic                 tck_busy;
  logic                 tck_rsp_valid;
  logic [RSP_WIDTH-1:0] tck_rsp_data;
  logic [          1:0] idle_edges_q;
  logic [          2:0] reset_edges_q;

  always_ff @(negedge tck) begin
    tck_req_valid_q <= req_free;
    tck_req_data_q  <= req_data_free;
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      idle_edges_q  <= '0;
      reset_edges_q <= '0;
    end else begin
      idle_edges_q <= {idle_edges_q[0], !tck_busy};
      if (reset_edges_q != '1) begin
        reset_edges_q <= reset_edges_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (trst_n) begin
      assume (!tck_req_valid_q || (!tck_busy && idle_edges_q == 2'b11 && reset_edges_q == '1));
    end
  end

  // Register file side: every request is answered in the cycle it arrives or
  // one cycle later, with its own data marked as executed
  logic                 clk_req_valid;
  logic [REQ_WIDTH-1:0] clk_req_data;
  logic                 clk_rsp_valid;
  logic [RSP_WIDTH-1:0] clk_rsp_data;
  logic                 rsp_wait_q;
  logic [REQ_WIDTH-1:0] rsp_wait_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_wait_q <= 1'b0;
    end else begin
      rsp_wait_q <= clk_req_valid && rsp_wait_free;
    end
  end

  always_ff @(posedge clk) begin
    if (clk_req_valid) begin
      rsp_wait_data_q <= clk_req_data;
    end
  end

  assign clk_rsp_valid = (clk_req_valid && !rsp_wait_free) || rsp_wait_q;
  assign clk_rsp_data  = {1'b0, rsp_wait_q ? rsp_wait_data_q : clk_req_data};

  uvl_handshake #(
      .REQ_WIDTH(REQ_WIDTH),
      .RSP_WIDTH(RSP_WIDTH),
      .RSP_STALE(RspStale)
  ) u_handshake (
      .tck          (tck),
      .trst_n       (trst_n),
      .tck_req_valid(tck_req_valid_q),
      .tck_req_data (tck_req_data_q),
      .tck_busy     (tck_busy),
      .tck_rsp_valid(tck_rsp_valid),
      .tck_rsp_data (tck_rsp_data),
      .clk          (clk),
      .rst_n        (rst_n),
      .clk_req_valid(clk_req_valid),
      .clk_req_data (clk_req_data),
      .clk_rsp_valid(clk_rsp_valid),
      .clk_rsp_data (clk_rsp_data)
  );

  // The last accepted request: its data, whether the TAP still waits for its
  // answer, whether it has executed, and whether rst_n met it
  logic                 accept;
  logic                 waiting_q;
  logic [REQ_WIDTH-1:0] last_data_q;
  logic                 executed_q;
  logic                 reset_met_q;
  logic [     AgeW-1:0] age_q;

  assign accept = trst_n && tck_req_valid_q && !tck_busy;

  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      waiting_q <= 1'b0;
    end else if (accept || tck_rsp_valid) begin
      waiting_q <= accept;
    end
  end

  always_ff @(negedge tck) begin
    if (accept) begin
      last_data_q <= tck_req_data_q;
    end
  end

  // Executions and rst_n seen by the request that is in flight
  logic accept_seen_q;
  logic accept_clk_q;

  always_ff @(negedge tck) begin
    accept_seen_q <= accept ^ accept_seen_q;
  end

  always_ff @(posedge clk) begin
    accept_clk_q <= accept_seen_q;
    if (accept_clk_q != accept_seen_q) begin
      executed_q  <= clk_req_valid;
      reset_met_q <= !rst_n;
    end else begin
      executed_q  <= executed_q || clk_req_valid;
      reset_met_q <= reset_met_q || !rst_n;
    end
  end

  // Answer time in tck cycles since the request or the last rst_n
  always_ff @(posedge tck or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (!waiting_q) begin
      age_q <= '0;
    end else if (age_q != '1) begin
      age_q <= age_q + 1'b1;
    end
  end

  // The answer word and the stale flag settle a clk cycle before the
  // acknowledge rises, so the tck synchronizers see them settled first
  logic                 ack_past_q;
  logic [RSP_WIDTH-1:0] answer_past_q;
  logic                 stale_past_q;
  logic                 settle_valid_q;

  always_ff @(posedge clk) begin
    ack_past_q     <= u_handshake.clk_tck_ack_level_q;
    answer_past_q  <= u_handshake.clk_tck_rsp_data_q;
    stale_past_q   <= u_handshake.clk_tck_rsp_stale_q;
    settle_valid_q <= rst_n;
  end

  always_ff @(posedge clk) begin
    if (rst_n && settle_valid_q && u_handshake.clk_tck_ack_level_q && !ack_past_q) begin
      assert (u_handshake.clk_tck_rsp_data_q == answer_past_q);
      assert (u_handshake.clk_tck_rsp_stale_q == stale_past_q);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Executed once, and only a request that the TAP made
      assert (!clk_req_valid || (accept_clk_q == accept_seen_q && !executed_q
              && clk_req_data == last_data_q));
    end
  end

  always_ff @(negedge tck) begin
    if (trst_n) begin
      // Answered once, with its own answer or the dropped answer after rst_n
      assert (!tck_rsp_valid || waiting_q);
      assert (!tck_rsp_valid || tck_rsp_data == {1'b0, last_data_q}
              || (tck_rsp_data == RspStale && reset_met_q));
      assert (age_q <= AgeLimit);
    end
  end

endmodule
