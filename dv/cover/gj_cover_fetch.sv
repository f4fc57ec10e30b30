// Cover points of one thread's loops in the front end

module gj_cover_fetch
  import gj_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input gj_redirect_t                   redirect_i,
    input gj_loop_t     [LoopLevels-1:0]  loops_i,
    input logic                           take_i,
    input logic                           loop_again_i,
    input logic                           loop_back_i,
    input logic                           playing_i,
    input logic                           begin_play_i,
    input logic         [           4:0]  fill_index_i
);

  logic [1:0] depth;

  assign depth = 2'(loops_i[0].active) + 2'(loops_i[1].active) + 2'(loops_i[2].active);

  // Loop-backs by nesting depth, from the buffer or from program memory
  covergroup cg_loop_backs with function sample (logic [1:0] nesting, logic buffered);
    depth_cp: coverpoint nesting {bins one = {1}; bins two = {2}; bins three = {3};}
    body_cp: coverpoint buffered {bins unbuffered = {1'b0}; bins buffered = {1'b1};}
    depth_body: cross depth_cp, body_cp;
  endgroup

  cg_loop_backs loop_backs = new();

  // Sample from a clocked block, because Verilator recorded no sample of the clocking event
  // form in the top-level testbench
  always @(posedge clk_i) begin
    if (rst_ni && take_i && loop_again_i && (playing_i || loop_back_i))
      loop_backs.sample(depth, playing_i);
  end

  // Full buffer and redirects while it plays
  dr9_full_body_buffered: cover property (@(posedge clk_i) disable iff (!rst_ni)
    begin_play_i && fill_index_i == 5'd31);
  redirect_while_playing: cover property (@(posedge clk_i) disable iff (!rst_ni)
    redirect_i.valid && playing_i);

endmodule

// The front end's loop state has no port, so these connect to its internal names
bind gj_fetch_thread gj_cover_fetch u_cover_fetch (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .redirect_i  (redirect_i),
    .loops_i     (loops_q),
    .take_i      (take),
    .loop_again_i(loop_again),
    .loop_back_i (loop_back),
    .playing_i   (playing_q),
    .begin_play_i(begin_play),
    .fill_index_i(fill_index)
);
