// ============================================================================
// fdb_hfill_rs.sv : reciprocal table of the fill weight sums
// ============================================================================

module fdb_hfill_rs (
    input  logic        i_clk,
    input  logic [10:0] i_sum,
    output logic [20:0] o_recip
);

  // Entries are floor(2^20 / S + 1/2). Only the sums that four candidates
  // with weights 256, 128, 85 and 64 can form are listed. Any other sum
  // cannot occur and reads as zero.
  logic [20:0] rs;

  always_comb begin
    case (i_sum)
      11'd64:   rs = 21'd16384;
      11'd85:   rs = 21'd12336;
      11'd128:  rs = 21'd8192;
      11'd149:  rs = 21'd7037;
      11'd170:  rs = 21'd6168;
      11'd192:  rs = 21'd5461;
      11'd213:  rs = 21'd4923;
      11'd256:  rs = 21'd4096;
      11'd277:  rs = 21'd3785;
      11'd298:  rs = 21'd3519;
      11'd320:  rs = 21'd3277;
      11'd341:  rs = 21'd3075;
      11'd384:  rs = 21'd2731;
      11'd405:  rs = 21'd2589;
      11'd426:  rs = 21'd2461;
      11'd448:  rs = 21'd2341;
      11'd469:  rs = 21'd2236;
      11'd512:  rs = 21'd2048;
      11'd533:  rs = 21'd1967;
      11'd554:  rs = 21'd1893;
      11'd576:  rs = 21'd1820;
      11'd597:  rs = 21'd1756;
      11'd640:  rs = 21'd1638;
      11'd661:  rs = 21'd1586;
      11'd682:  rs = 21'd1538;
      11'd704:  rs = 21'd1489;
      11'd725:  rs = 21'd1446;
      11'd768:  rs = 21'd1365;
      11'd832:  rs = 21'd1260;
      11'd853:  rs = 21'd1229;
      11'd896:  rs = 21'd1170;
      11'd1024: rs = 21'd1024;
      default:  rs = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    o_recip <= rs;
  end

endmodule
