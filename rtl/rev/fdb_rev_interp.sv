// ============================================================================
// fdb_rev_interp.sv : bilinear luma and chroma from a footprint
// ============================================================================

module fdb_rev_interp
  import fdb_pkg::*;
  import fdb_rev_pkg::*;
(
    input logic i_clk,

    input tex_rsp_t       i_rsp,
    input logic     [5:0] i_lfx,
    input logic     [5:0] i_lfy,
    input logic     [3:0] i_lcol0,
    input logic     [3:0] i_lcol1,
    input logic           i_lnext,
    input logic     [5:0] i_cfx,
    input logic     [5:0] i_cfy,
    input logic     [2:0] i_ccol0,
    input logic     [2:0] i_ccol1,
    input logic           i_cnext,

    output pix_t o_y,
    output pix_t o_cb,
    output pix_t o_cr
);

  localparam int WT_BITS = 13;
  localparam int PROD_BITS = WT_BITS + PIX_BITS;
  localparam int SUM_BITS = PROD_BITS + 2;
  localparam int ONE = 64;
  localparam int PLANES = 3;

  // Plane 0 luma, 1 Cb, 2 Cr. Corner index is 2 * row + column.
  typedef logic [3:0][PIX_BITS-1:0] corners_t;
  typedef logic [3:0][WT_BITS-1:0] weights_t;

  function automatic pix_t sample (input logic [TWORD_BITS-1:0] word, input logic [3:0] index);
    return word[index*PIX_BITS+:PIX_BITS];
  endfunction

  function automatic weights_t weights(input logic [5:0] fx, input logic [5:0] fy);
    logic [6:0] gx;
    logic [6:0] gy;
    gx = 7'(ONE) - 7'(fx);
    gy = 7'(ONE) - 7'(fy);
    weights[0] = WT_BITS'(gx) * WT_BITS'(gy);
    weights[1] = WT_BITS'(fx) * WT_BITS'(gy);
    weights[2] = WT_BITS'(gx) * WT_BITS'(fy);
    weights[3] = WT_BITS'(fx) * WT_BITS'(fy);
  endfunction

  // ==========================================================================
  // Stage 1: sample select and weights
  // ==========================================================================
  corners_t [PLANES-1:0] pix_r;
  weights_t [PLANES-1:0] wt_r;

  always_ff @(posedge i_clk) begin
    for (int row = 0; row < 2; row++) begin
      pix_r[0][2*row]   <= sample (i_rsp.luma[row][0], i_lcol0);
      pix_r[0][2*row+1] <= sample (i_rsp.luma[row][i_lnext], i_lcol1);
      pix_r[1][2*row]   <= sample (i_rsp.chroma[row][0], {i_ccol0, 1'b0});
      pix_r[1][2*row+1] <= sample (i_rsp.chroma[row][i_cnext], {i_ccol1, 1'b0});
      pix_r[2][2*row]   <= sample (i_rsp.chroma[row][0], {i_ccol0, 1'b1});
      pix_r[2][2*row+1] <= sample (i_rsp.chroma[row][i_cnext], {i_ccol1, 1'b1});
    end
    wt_r[0] <= weights(i_lfx, i_lfy);
    wt_r[1] <= weights(i_cfx, i_cfy);
    wt_r[2] <= weights(i_cfx, i_cfy);
  end

  // ==========================================================================
  // Stage 2: products
  // ==========================================================================
  logic [PLANES-1:0][3:0][PROD_BITS-1:0] prod_r;

  always_ff @(posedge i_clk) begin
    for (int plane = 0; plane < PLANES; plane++) begin
      for (int corner = 0; corner < 4; corner++) begin
        prod_r[plane][corner] <= PROD_BITS'(wt_r[plane][corner]) * PROD_BITS'(pix_r[plane][corner]);
      end
    end
  end

  // ==========================================================================
  // Stage 3: sums and rounding
  // ==========================================================================
  logic [PLANES-1:0][SUM_BITS-1:0] sum;
  pix_t [PLANES-1:0]               out_r;

  always_comb begin
    for (int plane = 0; plane < PLANES; plane++) begin
      sum[plane] = SUM_BITS'(prod_r[plane][0]) + SUM_BITS'(prod_r[plane][1])
                   + SUM_BITS'(prod_r[plane][2]) + SUM_BITS'(prod_r[plane][3])
                   + SUM_BITS'(2048);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int plane = 0; plane < PLANES; plane++) begin
      out_r[plane] <= sum[plane][12+:PIX_BITS];
    end
  end

  assign o_y  = out_r[0];
  assign o_cb = out_r[1];
  assign o_cr = out_r[2];

endmodule
