// Reduced decoder schedule for the scoreboard proof

module nrv_sched_rom (
    input  wire       rd_bg2,
    input  wire [8:0] rd_index,
    output reg  [8:0] rd_edge,
    output reg  [6:0] rd_col,
    output reg  [5:0] rd_row,
    output reg  [4:0] rd_pos,
    output reg        rd_first,
    output reg        rd_last,
    output reg        rd_first_read,
    output reg  [8:0] rd_prev_edge,
    input  wire       wr_bg2,
    input  wire [8:0] wr_index,
    output reg  [4:0] wr_pos,
    output reg        wr_last
);

  // Both graphs share one schedule of two layers of three edges. Layer 1 reads column 2 first,
  // right after layer 0 has read it last, and the write order differs from the read order.

  // Read order
  always @(*) begin
    rd_edge = 9'd0;
    rd_col = 7'd0;
    rd_row = 6'd0;
    rd_pos = 5'd0;
    rd_first = 1'b0;
    rd_last = 1'b0;
    rd_first_read = 1'b0;
    rd_prev_edge = 9'd0;
    case (rd_index)
      9'd0: begin
        rd_edge = 9'd0;
        rd_col = 7'd0;
        rd_row = 6'd0;
        rd_pos = 5'd0;
        rd_first = 1'b1;
        rd_first_read = 1'b1;
        rd_prev_edge = 9'd5;
      end
      9'd1: begin
        rd_edge = 9'd1;
        rd_col = 7'd1;
        rd_row = 6'd0;
        rd_pos = 5'd1;
        rd_first_read = 1'b1;
        rd_prev_edge = 9'd1;
      end
      9'd2: begin
        rd_edge = 9'd2;
        rd_col = 7'd2;
        rd_row = 6'd0;
        rd_pos = 5'd2;
        rd_last = 1'b1;
        rd_first_read = 1'b1;
        rd_prev_edge = 9'd3;
      end
      9'd3: begin
        rd_edge = 9'd3;
        rd_col = 7'd2;
        rd_row = 6'd1;
        rd_pos = 5'd0;
        rd_first = 1'b1;
        rd_prev_edge = 9'd2;
      end
      9'd4: begin
        rd_edge = 9'd4;
        rd_col = 7'd3;
        rd_row = 6'd1;
        rd_pos = 5'd1;
        rd_first_read = 1'b1;
        rd_prev_edge = 9'd4;
      end
      9'd5: begin
        rd_edge = 9'd5;
        rd_col = 7'd0;
        rd_row = 6'd1;
        rd_pos = 5'd2;
        rd_last = 1'b1;
        rd_prev_edge = 9'd0;
      end
      default: ;
    endcase
  end

  // Write order
  always @(*) begin
    wr_pos  = 5'd0;
    wr_last = 1'b0;
    case (wr_index)
      9'd0: wr_pos = 5'd1;
      9'd1: wr_pos = 5'd2;
      9'd2: begin
        wr_pos  = 5'd0;
        wr_last = 1'b1;
      end
      9'd3: wr_pos = 5'd0;
      9'd4: wr_pos = 5'd2;
      9'd5: begin
        wr_pos  = 5'd1;
        wr_last = 1'b1;
      end
      default: ;
    endcase
  end

endmodule
