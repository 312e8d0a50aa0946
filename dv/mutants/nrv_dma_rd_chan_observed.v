// DMA read channel with its data seen only while valid

module nrv_dma_rd_chan_observed (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         run,
    input  wire         req_valid,
    output wire         req_ready,
    input  wire [ 63:0] req_addr,
    input  wire [ 31:0] req_len,
    output wire         rd_valid,
    input  wire         rd_ready,
    output wire [511:0] rd_data,
    output wire         rd_last,
    output wire         rd_err,
    output wire         burst_valid,
    output wire [ 63:0] burst_addr,
    output wire [  2:0] burst_len,
    input  wire         burst_grant,
    input  wire         land_valid,
    input  wire [511:0] land_data,
    input  wire         land_err
);

  wire [511:0] data;

  // Use short bursts and a small landing buffer, which keep the proof small
  nrv_dma_rd_chan #(
      .BURST_BEATS(4),
      .BURST_W    (2),
      .LAND_DEPTH (8),
      .LAND_AW    (3)
  ) u_chan (
      .clk        (clk),
      .rst_n      (rst_n),
      .run        (run),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req_addr   (req_addr),
      .req_len    (req_len),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_data    (data),
      .rd_last    (rd_last),
      .rd_err     (rd_err),
      .burst_valid(burst_valid),
      .burst_addr (burst_addr),
      .burst_len  (burst_len),
      .burst_grant(burst_grant),
      .land_valid (land_valid),
      .land_data  (land_data),
      .land_err   (land_err)
  );

  assign rd_data = rd_valid ? data : 512'd0;

endmodule
