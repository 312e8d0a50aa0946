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
    output reg        wr_last,
    input  wire       ly_bg2,
    input  wire [5:0] ly_pos,
    output reg  [8:0] ly_start,
    output reg  [4:0] ly_degree,
    output reg  [5:0] ly_row
);

  // The BG1 table has a three-edge and a ten-edge layer. Its layer 1 reads column 2 first, right
  // after layer 0 has read it last, and column 0 two edges later, so both forwarding paths are
  // taken in iteration 1. The proofs that take layer skipping as a free choice (NRV_FREE_SKIP) add
  // two two-edge layers. The prefetch runs up to eight edges ahead of the issue stage and leaves a
  // layer out only once the issue stage has begun the stream iteration, so layer 2, at index 13,
  // is the layer it can leave out, and layer 1, at index 3, never is. Every layer from layer 1 on
  // writes column 1 last. The BG2 table has a two-edge and a three-edge layer, so a BG2 block that
  // follows a BG1 block stalls on its own column 1 while the BG1 block writes its column 1 last.
  // Most layers write in an order different from their read order.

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
    case ({
      rd_bg2, rd_index
    })
      {
        1'b0, 9'd0
      } : begin
        rd_edge = 9'd0;
        rd_col = 7'd0;
        rd_row = 6'd0;
        rd_pos = 5'd0;
        rd_first = 1'b1;
        rd_last = 1'b0;
        rd_first_read = 1'b1;
        rd_prev_edge = 9'd5;
      end
      {
        1'b0, 9'd1
      } : begin
        rd_edge = 9'd1;
        rd_col = 7'd1;
        rd_row = 6'd0;
        rd_pos = 5'd1;
        rd_first = 1'b0;
        rd_last = 1'b0;
        rd_first_read = 1'b1;
`ifdef NRV_FREE_SKIP
        rd_prev_edge = 9'd16;
`else
        rd_prev_edge = 9'd12;
`endif
      end
      {
        1'b0, 9'd2
      } : begin
        rd_edge = 9'd2;
        rd_col = 7'd2;
        rd_row = 6'd0;
        rd_pos = 5'd2;
        rd_first = 1'b0;
        rd_last = 1'b1;
        rd_first_read = 1'b1;
        rd_prev_edge = 9'd3;
      end
      {
        1'b0, 9'd3
      } : begin
        rd_edge = 9'd3;
        rd_col = 7'd2;
        rd_row = 6'd1;
        rd_pos = 5'd0;
        rd_first = 1'b1;
        rd_last = 1'b0;
        rd_first_read = 1'b0;
        rd_prev_edge = 9'd2;
      end
      {
        1'b0, 9'd4
      } : begin
        rd_edge = 9'd4;
        rd_col = 7'd3;
        rd_row = 6'd1;
        rd_pos = 5'd1;
        rd_first = 1'b0;
        rd_last = 1'b0;
        rd_first_read = 1'b1;
`ifdef NRV_FREE_SKIP
        rd_prev_edge = 9'd13;
`else
        rd_prev_edge = 9'd4;
`endif
      end
      {
        1'b0, 9'd5
      } : begin
        rd_edge = 9'd5;
        rd_col = 7'd0;
        rd_row = 6'd1;
        rd_pos = 5'd2;
        rd_first = 1'b0;
        rd_last = 1'b0;
        rd_first_read = 1'b0;
        rd_prev_edge = 9'd0;
      end
      {
        1'b0, 9'd6
      } : begin
        rd_edge = 9'd6;
        rd_col = 7'd4;
        rd_row = 6'd1;
        rd_pos = 5'd3;
        rd_first = 1'b0;
        rd_last = 1'b0;
        rd_first_read = 1'b1;
        rd_prev_edge = 9'd6;
      end
      {
        1'b0, 9'd7
      } : begin
        rd_edge = 9'd7;
        rd_col = 7'd5;
        rd_row = 6'd1;
        rd_pos = 5'd4;
        rd_first = 1'b0;
        rd_last = 1'b0;
        rd_first_read = 1'b1;
`ifdef NRV_FREE_SKIP
        rd_prev_edge = 9'd15;
`else
        rd_prev_edge = 9'd7;
`endif
      end
      {
        1'b0, 9'd8
      } : begin
        rd_edge = 9'd8;
        rd_col = 7'd6;
        rd_row = 6'd1;
        rd_pos = 5'd5;
        rd_first = 1'b0;
        rd_last = 1'b0;
        rd_first_read = 1'b1;
        rd_prev_edge = 9'd8;
      end
      {
        1'b0, 9'd9
      } : begin
        rd_edge = 9'd9;
        rd_col = 7'd7;
        rd_row = 6'd1;
        rd_pos = 5'd6;
        rd_first = 1'b0;
        rd_last = 1'b0;
        rd_first_read = 1'b1;
        rd_prev_edge = 9'd9;
      end
      {
        1'b0, 9'd10
      } : begin
        rd_edge = 9'd10;
        rd_col = 7'd8;
        rd_row = 6'd1;
        rd_pos = 5'd7;
        rd_first = 1'b0;
        rd_last = 1'b0;
        rd_first_read = 1'b1;
        rd_prev_edge = 9'd10;
      end
      {
        1'b0, 9'd11
      } : begin
        rd_edge = 9'd11;
        rd_col = 7'd9;
        rd_row = 6'd1;
        rd_pos = 5'd8;
        rd_first = 1'b0;
        rd_last = 1'b0;
        rd_first_read = 1'b1;
        rd_prev_edge = 9'd11;
      end
      {
        1'b0, 9'd12
      } : begin
        rd_edge = 9'd12;
        rd_col = 7'd1;
        rd_row = 6'd1;
        rd_pos = 5'd9;
        rd_first = 1'b0;
        rd_last = 1'b1;
        rd_first_read = 1'b0;
        rd_prev_edge = 9'd1;
      end
`ifdef NRV_FREE_SKIP
      {
        1'b0, 9'd13
      } : begin
        rd_edge = 9'd13;
        rd_col = 7'd3;
        rd_row = 6'd2;
        rd_pos = 5'd0;
        rd_first = 1'b1;
        rd_last = 1'b0;
        rd_first_read = 1'b0;
        rd_prev_edge = 9'd4;
      end
      {
        1'b0, 9'd14
      } : begin
        rd_edge = 9'd14;
        rd_col = 7'd1;
        rd_row = 6'd2;
        rd_pos = 5'd1;
        rd_first = 1'b0;
        rd_last = 1'b1;
        rd_first_read = 1'b0;
        rd_prev_edge = 9'd12;
      end
      {
        1'b0, 9'd15
      } : begin
        rd_edge = 9'd15;
        rd_col = 7'd5;
        rd_row = 6'd3;
        rd_pos = 5'd0;
        rd_first = 1'b1;
        rd_last = 1'b0;
        rd_first_read = 1'b0;
        rd_prev_edge = 9'd7;
      end
      {
        1'b0, 9'd16
      } : begin
        rd_edge = 9'd16;
        rd_col = 7'd1;
        rd_row = 6'd3;
        rd_pos = 5'd1;
        rd_first = 1'b0;
        rd_last = 1'b1;
        rd_first_read = 1'b0;
        rd_prev_edge = 9'd14;
      end
`endif
      {
        1'b1, 9'd0
      } : begin
        rd_edge = 9'd0;
        rd_col = 7'd0;
        rd_row = 6'd0;
        rd_pos = 5'd0;
        rd_first = 1'b1;
        rd_last = 1'b0;
        rd_first_read = 1'b1;
        rd_prev_edge = 9'd4;
      end
      {
        1'b1, 9'd1
      } : begin
        rd_edge = 9'd1;
        rd_col = 7'd1;
        rd_row = 6'd0;
        rd_pos = 5'd1;
        rd_first = 1'b0;
        rd_last = 1'b1;
        rd_first_read = 1'b1;
        rd_prev_edge = 9'd2;
      end
      {
        1'b1, 9'd2
      } : begin
        rd_edge = 9'd2;
        rd_col = 7'd1;
        rd_row = 6'd1;
        rd_pos = 5'd0;
        rd_first = 1'b1;
        rd_last = 1'b0;
        rd_first_read = 1'b0;
        rd_prev_edge = 9'd1;
      end
      {
        1'b1, 9'd3
      } : begin
        rd_edge = 9'd3;
        rd_col = 7'd2;
        rd_row = 6'd1;
        rd_pos = 5'd1;
        rd_first = 1'b0;
        rd_last = 1'b0;
        rd_first_read = 1'b1;
        rd_prev_edge = 9'd3;
      end
      {
        1'b1, 9'd4
      } : begin
        rd_edge = 9'd4;
        rd_col = 7'd0;
        rd_row = 6'd1;
        rd_pos = 5'd2;
        rd_first = 1'b0;
        rd_last = 1'b1;
        rd_first_read = 1'b0;
        rd_prev_edge = 9'd0;
      end
      default: ;
    endcase
  end

  // Write order
  always @(*) begin
    wr_pos  = 5'd0;
    wr_last = 1'b0;
    case ({
      wr_bg2, wr_index
    })
      {
        1'b0, 9'd0
      } : begin
        wr_pos  = 5'd1;
        wr_last = 1'b0;
      end
      {
        1'b0, 9'd1
      } : begin
        wr_pos  = 5'd2;
        wr_last = 1'b0;
      end
      {
        1'b0, 9'd2
      } : begin
        wr_pos  = 5'd0;
        wr_last = 1'b1;
      end
      {
        1'b0, 9'd3
      } : begin
        wr_pos  = 5'd0;
        wr_last = 1'b0;
      end
      {
        1'b0, 9'd4
      } : begin
        wr_pos  = 5'd2;
        wr_last = 1'b0;
      end
      {
        1'b0, 9'd5
      } : begin
        wr_pos  = 5'd4;
        wr_last = 1'b0;
      end
      {
        1'b0, 9'd6
      } : begin
        wr_pos  = 5'd6;
        wr_last = 1'b0;
      end
      {
        1'b0, 9'd7
      } : begin
        wr_pos  = 5'd8;
        wr_last = 1'b0;
      end
      {
        1'b0, 9'd8
      } : begin
        wr_pos  = 5'd1;
        wr_last = 1'b0;
      end
      {
        1'b0, 9'd9
      } : begin
        wr_pos  = 5'd3;
        wr_last = 1'b0;
      end
      {
        1'b0, 9'd10
      } : begin
        wr_pos  = 5'd5;
        wr_last = 1'b0;
      end
      {
        1'b0, 9'd11
      } : begin
        wr_pos  = 5'd7;
        wr_last = 1'b0;
      end
      {
        1'b0, 9'd12
      } : begin
        wr_pos  = 5'd9;
        wr_last = 1'b1;
      end
`ifdef NRV_FREE_SKIP
      {
        1'b0, 9'd13
      } : begin
        wr_pos  = 5'd0;
        wr_last = 1'b0;
      end
      {
        1'b0, 9'd14
      } : begin
        wr_pos  = 5'd1;
        wr_last = 1'b1;
      end
      {
        1'b0, 9'd15
      } : begin
        wr_pos  = 5'd0;
        wr_last = 1'b0;
      end
      {
        1'b0, 9'd16
      } : begin
        wr_pos  = 5'd1;
        wr_last = 1'b1;
      end
`endif
      {
        1'b1, 9'd0
      } : begin
        wr_pos  = 5'd0;
        wr_last = 1'b0;
      end
      {
        1'b1, 9'd1
      } : begin
        wr_pos  = 5'd1;
        wr_last = 1'b1;
      end
      {
        1'b1, 9'd2
      } : begin
        wr_pos  = 5'd2;
        wr_last = 1'b0;
      end
      {
        1'b1, 9'd3
      } : begin
        wr_pos  = 5'd0;
        wr_last = 1'b0;
      end
      {
        1'b1, 9'd4
      } : begin
        wr_pos  = 5'd1;
        wr_last = 1'b1;
      end
      default: ;
    endcase
  end

  // Layer order
  always @(*) begin
    ly_start  = 9'd0;
    ly_degree = 5'd0;
    ly_row    = 6'd0;
    case ({
      ly_bg2, ly_pos
    })
      {
        1'b0, 6'd0
      } : begin
        ly_start  = 9'd0;
        ly_degree = 5'd3;
        ly_row    = 6'd0;
      end
      {
        1'b0, 6'd1
      } : begin
        ly_start  = 9'd3;
        ly_degree = 5'd10;
        ly_row    = 6'd1;
      end
`ifdef NRV_FREE_SKIP
      {
        1'b0, 6'd2
      } : begin
        ly_start  = 9'd13;
        ly_degree = 5'd2;
        ly_row    = 6'd2;
      end
      {
        1'b0, 6'd3
      } : begin
        ly_start  = 9'd15;
        ly_degree = 5'd2;
        ly_row    = 6'd3;
      end
`endif
      {
        1'b1, 6'd0
      } : begin
        ly_start  = 9'd0;
        ly_degree = 5'd2;
        ly_row    = 6'd0;
      end
      {
        1'b1, 6'd1
      } : begin
        ly_start  = 9'd2;
        ly_degree = 5'd3;
        ly_row    = 6'd1;
      end
      default: ;
    endcase
  end

endmodule
