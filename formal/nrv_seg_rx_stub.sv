// Receive segmentation stand-in for the ordering proof

module nrv_seg_rx #(
    parameter BYTES_W  = 17,
    parameter KBYTES_W = 11
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                s_job_valid,
    output wire                s_job_ready,
    input  wire [ BYTES_W-1:0] s_job_a_bytes,
    input  wire [KBYTES_W-1:0] s_job_kprime_bytes,
    input  wire                s_job_multi,
    input  wire                s_job_crc24a,
    input  wire                s_hd_valid,
    output wire                s_hd_ready,
    input  wire [        63:0] s_hd_data,
    input  wire                s_hd_last,
    input  wire                fin_valid,
    output wire                fin_ready,
    output wire                m_out_valid,
    input  wire                m_out_ready,
    output wire [       511:0] m_out_data,
    output wire                m_out_last,
    output wire                cb_valid,
    output wire                cb_crc_ok,
    output wire                tb_crc_ok,
    output wire                busy
);

  // Free CRC results and input stalls; one output beat per job
  (* anyseq *)reg crc_any;
  (* anyseq *)reg stall_any;

  reg busy_reg;
  reg fin_reg;
  reg gap_reg;
  reg beat_left_reg;

  assign s_job_ready = !busy_reg;
  assign s_hd_ready  = busy_reg && !fin_reg && !gap_reg && !stall_any;
  assign fin_ready   = busy_reg && !fin_reg && !gap_reg;
  assign m_out_valid = busy_reg && fin_reg && beat_left_reg;
  assign m_out_data  = 512'd0;
  assign m_out_last  = 1'b1;
  assign cb_valid    = gap_reg;
  assign cb_crc_ok   = crc_any;
  assign tb_crc_ok   = crc_any;
  assign busy        = busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg      <= 1'b0;
      fin_reg       <= 1'b0;
      gap_reg       <= 1'b0;
      beat_left_reg <= 1'b0;
    end else begin
      gap_reg <= s_hd_valid && s_hd_ready && s_hd_last;
      if (s_job_valid && s_job_ready) begin
        busy_reg      <= 1'b1;
        beat_left_reg <= 1'b1;
      end
      if (fin_valid && fin_ready) fin_reg <= 1'b1;
      if (m_out_valid && m_out_ready) beat_left_reg <= 1'b0;
      if (fin_reg && !beat_left_reg) begin
        busy_reg <= 1'b0;
        fin_reg  <= 1'b0;
      end
    end
  end

endmodule
