// OTP read engine with one read outstanding
//
// A client hands over one address with a tag, and the engine raises otp_req
// for one cycle and waits for the answer, which then passes the SECDED decoder
// with the tag. A flush cancels the read in flight. The OTP port has no tag, so
// a cancelled read stays outstanding at the port until it is answered and its
// answer is dropped, and only then is the next request issued. Otherwise a late
// answer could be taken for the next read.
module uvl_store_read
  import uvl_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input logic clk,
    input logic rst_n,

    // Client
    input  logic                  client_req_valid,
    input  logic [OTP_ADDR_W-1:0] client_req_addr,
    input  logic [     TAG_W-1:0] client_req_tag,
    output logic                  client_req_ready,
    input  logic                  client_flush,
    output logic                  client_rsp_valid,
    output logic                  client_rsp_seen,
    output logic [OTP_DATA_W-1:0] client_rsp_data,
    output logic [     TAG_W-1:0] client_rsp_tag,
    output logic                  client_rsp_corrected,
    output logic                  client_rsp_uncorrectable,

    // OTP port
    output logic                   otp_req,
    output logic [ OTP_ADDR_W-1:0] otp_addr,
    input  logic                   otp_rvalid,
    input  logic [ OTP_DATA_W-1:0] otp_rdata,
    input  logic [OTP_CHECK_W-1:0] otp_rcheck,
    input  logic                   otp_rerror,
    output logic                   otp_wait
);

  logic                  otp_req_q;
  logic [OTP_ADDR_W-1:0] otp_addr_q;
  logic                  read_outstanding_q;
  logic                  read_discard_q;
  logic [     TAG_W-1:0] read_tag_q;
  logic                  read_answered;
  logic                  read_accept;
  logic                  read_forward;

  // An answer in the request cycle itself cannot belong to this read
  assign read_answered    = read_outstanding_q && !otp_req_q && otp_rvalid;
  assign client_req_ready = (!read_outstanding_q || read_answered) && !client_flush;
  assign read_accept      = client_req_valid && client_req_ready;
  assign read_forward     = read_answered && !read_discard_q && !client_flush;

  // Request and outstanding read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      otp_req_q          <= 1'b0;
      otp_addr_q         <= '0;
      read_outstanding_q <= 1'b0;
      read_discard_q     <= 1'b0;
    end else begin
      otp_req_q <= read_accept;
      if (read_accept) begin
        otp_addr_q <= client_req_addr;
      end

      if (read_accept) begin
        read_outstanding_q <= 1'b1;
      end else if (read_answered) begin
        read_outstanding_q <= 1'b0;
      end

      if (read_accept || read_answered) begin
        read_discard_q <= 1'b0;
      end else if (client_flush && read_outstanding_q) begin
        read_discard_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_accept) begin
      read_tag_q <= client_req_tag;
    end
  end

  assign otp_req  = otp_req_q;
  assign otp_addr = otp_addr_q;
  assign otp_wait = read_outstanding_q;

  // Decode
  uvl_store_secded #(
      .TAG_W(TAG_W)
  ) u_secded (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (client_flush),
      .in_valid         (read_forward),
      .in_seen          (read_answered),
      .in_data          (otp_rdata),
      .in_check         (otp_rcheck),
      .in_error         (otp_rerror),
      .in_tag           (read_tag_q),
      .out_valid        (client_rsp_valid),
      .out_seen         (client_rsp_seen),
      .out_data         (client_rsp_data),
      .out_tag          (client_rsp_tag),
      .out_corrected    (client_rsp_corrected),
      .out_uncorrectable(client_rsp_uncorrectable)
  );

endmodule
