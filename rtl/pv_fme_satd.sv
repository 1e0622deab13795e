// Candidate samples and 4x4 Hadamard SATD
module pv_fme_satd
  import pv_pkg::*;
  import pv_fme_pkg::*;
#(
    parameter int unsigned CAND = 4
) (
    input  logic                              i_clk,
    input  logic [       8:0][8:0][PIX_W-1:0] i_window,
    input  logic                              i_quarter,
    input  logic                              i_mixed,
    input  logic [       3:0][3:0][PIX_W-1:0] i_src,
    output logic [       3:0][3:0][PIX_W-1:0] o_pred,
    output logic [SATD_W-1:0]                 o_satd
);

  localparam int OFFSET_X = int'(CAND % 3) - 1;
  localparam int OFFSET_Y = int'(CAND / 3) - 1;
  localparam int unsigned DIFF_W = PIX_W + 1;
  localparam int unsigned STEP_W = DIFF_W + 1;
  localparam int unsigned ROW_W = DIFF_W + 2;
  localparam int unsigned COL_W = ROW_W + 1;
  localparam int unsigned COEF_W = ROW_W + 2;
  localparam int unsigned PART_W = COEF_W + 2;

  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [ROW_W-1:0] row_coef_t;
  typedef logic signed [COL_W-1:0] col_coef_t;
  typedef logic signed [COEF_W-1:0] coef_t;

  function automatic logic [PIX_W-1:0] average(input logic [PIX_W-1:0] a,
                                               input logic [PIX_W-1:0] b);
    logic [PIX_W:0] sum;
    sum = (PIX_W + 1)'(a) + (PIX_W + 1)'(b) + (PIX_W + 1)'(1);
    return PIX_W'(sum >> 1);
  endfunction

  // Form the candidate samples
  logic [3:0][3:0][PIX_W-1:0] pred_r;
  logic [3:0][3:0][PIX_W-1:0] src_r;

  always_ff @(posedge i_clk) begin
    for (int y = 0; y < 4; y++) begin
      for (int x = 0; x < 4; x++) begin
        int cy;
        int cx;
        logic [PIX_W-1:0] first;
        logic [PIX_W-1:0] second;
        cy = 1 + 2 * y;
        cx = 1 + 2 * x;
        if (!i_quarter) begin
          first  = i_window[cy+OFFSET_Y][cx+OFFSET_X];
          second = first;
        end else if (OFFSET_X != 0 && OFFSET_Y != 0 && !i_mixed) begin
          // Diagonal quarter samples next to G or j average the two other half samples
          first  = i_window[cy][cx+OFFSET_X];
          second = i_window[cy+OFFSET_Y][cx];
        end else begin
          first  = i_window[cy][cx];
          second = i_window[cy+OFFSET_Y][cx+OFFSET_X];
        end
        pred_r[y][x] <= average(first, second);
      end
    end
    src_r <= i_src;
  end

  assign o_pred = pred_r;

  // Difference and first butterflies of the rows
  step_t [3:0][3:0] row_step_r;

  always_ff @(posedge i_clk) begin
    for (int y = 0; y < 4; y++) begin
      logic signed [DIFF_W-1:0] diff[4];
      for (int x = 0; x < 4; x++) diff[x] = DIFF_W'(src_r[y][x]) - DIFF_W'(pred_r[y][x]);
      row_step_r[y][0] <= step_t'(diff[0]) + step_t'(diff[1]);
      row_step_r[y][1] <= step_t'(diff[0]) - step_t'(diff[1]);
      row_step_r[y][2] <= step_t'(diff[2]) + step_t'(diff[3]);
      row_step_r[y][3] <= step_t'(diff[2]) - step_t'(diff[3]);
    end
  end

  // Finish the rows and start the columns
  col_coef_t [3:0][3:0] col_step_r;

  always_ff @(posedge i_clk) begin
    row_coef_t row[4][4];
    for (int y = 0; y < 4; y++) begin
      row[y][0] = row_coef_t'(row_step_r[y][0]) + row_coef_t'(row_step_r[y][2]);
      row[y][1] = row_coef_t'(row_step_r[y][0]) - row_coef_t'(row_step_r[y][2]);
      row[y][2] = row_coef_t'(row_step_r[y][1]) - row_coef_t'(row_step_r[y][3]);
      row[y][3] = row_coef_t'(row_step_r[y][1]) + row_coef_t'(row_step_r[y][3]);
    end
    for (int x = 0; x < 4; x++) begin
      col_step_r[0][x] <= col_coef_t'(row[0][x]) + col_coef_t'(row[1][x]);
      col_step_r[1][x] <= col_coef_t'(row[0][x]) - col_coef_t'(row[1][x]);
      col_step_r[2][x] <= col_coef_t'(row[2][x]) + col_coef_t'(row[3][x]);
      col_step_r[3][x] <= col_coef_t'(row[2][x]) - col_coef_t'(row[3][x]);
    end
  end

  // Finish the columns and add the magnitudes by column
  logic [3:0][PART_W-1:0] partial_r;
  logic [SATD_W-1:0] satd_r;

  always_ff @(posedge i_clk) begin
    for (int x = 0; x < 4; x++) begin
      coef_t coef[4];
      logic [COEF_W-2:0] magnitude[4];
      coef[0] = coef_t'(col_step_r[0][x]) + coef_t'(col_step_r[2][x]);
      coef[1] = coef_t'(col_step_r[0][x]) - coef_t'(col_step_r[2][x]);
      coef[2] = coef_t'(col_step_r[1][x]) - coef_t'(col_step_r[3][x]);
      coef[3] = coef_t'(col_step_r[1][x]) + coef_t'(col_step_r[3][x]);
      for (int y = 0; y < 4; y++) magnitude[y] = (COEF_W - 1)'(coef[y] < 0 ? -coef[y] : coef[y]);
      partial_r[x] <= PART_W'(magnitude[0]) + PART_W'(magnitude[1]) + PART_W'(magnitude[2]) +
          PART_W'(magnitude[3]);
    end
  end

  // Add the columns
  always_ff @(posedge i_clk) begin
    logic [PART_W+1:0] total;
    total  = (PART_W + 2)'(partial_r[0]) + (PART_W + 2)'(partial_r[1]) +
        (PART_W + 2)'(partial_r[2]) + (PART_W + 2)'(partial_r[3]);
    satd_r <= SATD_W'(total >> 1);
  end

  assign o_satd = satd_r;

endmodule
