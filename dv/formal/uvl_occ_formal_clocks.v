// Clock controller proof, both clocks and the gated clocks in global time
module uvl_occ_formal_clocks (
    input wire       rst_b_n,
    input wire       rst_release,
    input wire [12:0] seq_occ_free,
    input wire [1:0] isol_occ_free,
    input wire       force_safe_free
);

  // clk toggles every step, clk_b rises with every second clk rise
  reg  [1:0] phase_q;
  wire       clk = phase_q[0];
  wire       clk_b = ~(phase_q[1] ^ phase_q[0]);

  always @($global_clock) phase_q <= phase_q + 2'd1;

  wire       rst_n;
  wire       part_clk_a;
  wire       part_clk_b;
  wire       gate_a_latched;
  wire       gate_b_latched;
  wire       gate_a_enable;
  wire       gate_b_enable;
  wire       capture_start;
  wire       capture_done;
  wire       capture_busy;
  wire       train_stop;
  wire [7:0] train_cfg;
  wire       functional_clocks;

  uvl_occ_formal u_formal (
      .clk              (clk),
      .clk_b            (clk_b),
      .rst_b_n          (rst_b_n),
      .rst_release      (rst_release),
      .seq_occ_free     (seq_occ_free),
      .isol_occ_free    (isol_occ_free),
      .force_safe_free  (force_safe_free),
      .rst_n            (rst_n),
      .part_clk_a       (part_clk_a),
      .part_clk_b       (part_clk_b),
      .gate_a_latched   (gate_a_latched),
      .gate_b_latched   (gate_b_latched),
      .gate_a_enable    (gate_a_enable),
      .gate_b_enable    (gate_b_enable),
      .capture_start    (capture_start),
      .capture_done     (capture_done),
      .capture_busy     (capture_busy),
      .train_stop       (train_stop),
      .train_cfg        (train_cfg),
      .functional_clocks(functional_clocks)
  );

  // Previous step
  reg init_q = 1'b1;
  reg clk_q, clk_b_q, part_a_q, part_b_q, latched_a_q, latched_b_q;
  reg start_q, done_q, busy_q, stop_q, functional_q;

  always @($global_clock) begin
    init_q       <= 1'b0;
    clk_q        <= clk;
    clk_b_q      <= clk_b;
    part_a_q     <= part_clk_a;
    part_b_q     <= part_clk_b;
    latched_a_q  <= gate_a_latched;
    latched_b_q  <= gate_b_latched;
    start_q      <= capture_start;
    done_q       <= capture_done;
    busy_q       <= capture_busy;
    stop_q       <= train_stop;
    functional_q <= functional_clocks;
  end

  always @* if (init_q) assume (!rst_n);

  wire clk_rise = clk && !clk_q;
  wire clk_b_rise = clk_b && !clk_b_q;
  wire pulse_a = part_clk_a && !part_a_q;
  wire pulse_b = part_clk_b && !part_b_q;

  // Capture window, from the edge after the train is accepted to the edge of
  // its last pulse, with the clk side values as they stood before each edge
  reg       window_q = 1'b0;
  reg       cut_q;
  reg [2:0] count_a_q;
  reg [2:0] count_b_q;

  wire [2:0] wanted_a = {1'b0, train_cfg[1:0]} + 3'd1;
  wire [2:0] wanted_b = {1'b0, train_cfg[3:2]} + 3'd1;
  wire [2:0] total_a = count_a_q + {2'b0, pulse_a};
  wire [2:0] total_b = count_b_q + {2'b0, pulse_b};
  wire       in_window = window_q && !(clk_rise && start_q);

  always @($global_clock) begin
    if (!rst_n) begin
      window_q <= 1'b0;
    end else if (clk_rise) begin
      if (start_q) begin
        window_q  <= 1'b1;
        cut_q     <= stop_q;
        count_a_q <= 3'd0;
        count_b_q <= 3'd0;
      end else if (window_q) begin
        count_a_q <= total_a;
        count_b_q <= total_b;
        cut_q     <= cut_q | stop_q;
        if (!busy_q) window_q <= 1'b0;
      end
    end
  end

  always @* begin
    if (!init_q && rst_n) begin
      // Gated clocks pass whole pulses of their clocks
      assert (!part_clk_a || clk);
      assert (!part_clk_b || clk_b);
      assert (!pulse_a || clk_rise);
      assert (!pulse_b || clk_b_rise);
      assert (!(part_a_q && clk) || part_clk_a);
      assert (!(part_b_q && clk_b) || part_clk_b);

      // Each gate enable moves only while its clock is low
      assert (!(clk && clk_q) || gate_a_latched == latched_a_q);
      assert (!(clk_b && clk_b_q) || gate_b_latched == latched_b_q);

      // Exactly the programmed pulses in a window that nothing cut short
      if (in_window && clk_rise) begin
        assert (total_a <= wanted_a);
        assert (total_b <= wanted_b);
        if (!busy_q && done_q && !cut_q && !stop_q) begin
          assert (total_a == wanted_a);
          assert (total_b == wanted_b);
        end
      end

      // Outside the windows test mode pulses both clocks together (shifts)
      if (!in_window && !functional_q) begin
        assert (pulse_a == pulse_b);
      end
    end
  end

endmodule
