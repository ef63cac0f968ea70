// Rate-matching cover points, bound to rate recovery.
module gsk_front_cover
  import gsk_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        req_valid_i,
    input logic        req_ready_o,
    input gsk_rr_req_t req_i
);

  logic req_fire;

  assign req_fire = req_valid_i && req_ready_o;

  // COVER POINTS
  mode_repeat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_fire && req_i.mode == RmRepeat);
  mode_puncture :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_fire && req_i.mode == RmPuncture);
  mode_shorten :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_fire && req_i.mode == RmShorten);

endmodule

bind gsk_rate_recovery gsk_front_cover u_front_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(req_valid_i),
    .req_ready_o(req_ready_o),
    .req_i      (req_i)
);
