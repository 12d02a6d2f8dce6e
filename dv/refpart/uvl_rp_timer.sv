// Prescaled timer with a compare flag
module uvl_rp_timer
  import uvl_rp_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         write_count,
    input  logic         write_compare,
    input  logic         write_control,
    input  word_t        write_data,
    output word_t        count,
    output word_t        compare,
    output logic  [15:0] control,
    output logic         timer_event,
    input  logic         tp_tick
);

  typedef struct packed {
    logic [7:0] prescale;
    logic       auto_reload;
    logic       enable;
  } control_t;

  control_t       control_q;
  word_t          count_q;
  word_t          compare_q;
  logic     [7:0] prescale_q;
  logic           event_q;
  logic           tick;
  logic           reached;

  // Control point: the 8-bit prescale compare rarely matches
  assign tick    = (control_q.enable && (prescale_q == control_q.prescale)) || tp_tick;
  assign reached = (count_q >= compare_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_q <= '0;
    end else if (write_control) begin
      control_q <= '{
          prescale: write_data[15:8],
          auto_reload: write_data[2],
          enable: write_data[0]
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_q <= '0;
    end else if (!control_q.enable || tick) begin
      prescale_q <= '0;
    end else begin
      prescale_q <= prescale_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (write_count) begin
      count_q <= write_data;
    end else if (tick) begin
      count_q <= (reached && control_q.auto_reload) ? '0 : count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_q <= '1;
    end else if (write_compare) begin
      compare_q <= write_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= 1'b0;
    end else if (write_control && write_data[1]) begin
      event_q <= 1'b0;
    end else if (tick && reached) begin
      event_q <= 1'b1;
    end
  end

  assign count = count_q;
  assign compare = compare_q;
  assign control = {control_q.prescale, 5'b00000, control_q.auto_reload, event_q, control_q.enable};
  assign timer_event = event_q;

endmodule
