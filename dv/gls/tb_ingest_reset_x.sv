// Reset from unknown state of the synthesized ingest, for Icarus with four-state cells

`timescale 1ps / 1ps

module tb_ingest_reset_x;

  localparam int CoreHalf = 873;
  localparam int FeHalf = 12219;
  localparam int BlockSamples = 256;
  localparam int FeCycles = 300;
  localparam int TapIndexW = 40;
  localparam int PostW = 65;
  localparam int BlockW = 32;

  logic clk_i = 1'b0;
  logic fe_clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic fe_rst_ni = 1'b1;
  logic fe_valid_i = 1'b0;
  logic [3:0] fe_i_i = '0;
  logic [3:0] fe_q_i = '0;
  wire fe_accept_o;
  wire [63:0] raw_rd_data_o;
  wire [95:0] dec_rd_data_o;
  wire [127:0] blk_tag_o;
  wire [15:0] blk_void_o;
  wire [31:0] fill_block_o;
  wire [39:0] count_o;
  wire post_valid_o;
  wire [PostW-1:0] post_o;
  wire evt_valid_o;
  wire [75:0] evt_o;
  wire snap_valid_o;
  wire [51:0] snap_o;
  wire snap_cut_o;

  always #(CoreHalf) clk_i = ~clk_i;

  initial begin
    #(CoreHalf / 3);
    forever #(FeHalf) fe_clk_i = ~fe_clk_i;
  end

  sx_ingest u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fe_clk_i     (fe_clk_i),
      .fe_rst_ni    (fe_rst_ni),
      .fe_valid_i   (fe_valid_i),
      .fe_i_i       (fe_i_i),
      .fe_q_i       (fe_q_i),
      .fe_accept_o  (fe_accept_o),
      .raw_rd_en_i  (1'b0),
      .raw_rd_addr_i(9'd0),
      .raw_rd_data_o(raw_rd_data_o),
      .dec_rd_en_i  (1'b0),
      .dec_rd_addr_i(7'd0),
      .dec_rd_data_o(dec_rd_data_o),
      .blk_tag_o    (blk_tag_o),
      .blk_void_o   (blk_void_o),
      .fill_block_o (fill_block_o),
      .count_o      (count_o),
      .post_valid_o (post_valid_o),
      .post_o       (post_o),
      .evt_valid_o  (evt_valid_o),
      .evt_o        (evt_o),
      .snap_valid_o (snap_valid_o),
      .snap_o       (snap_o),
      .snap_cut_o   (snap_cut_o)
  );

  integer errors = 0;
  integer accepted = 0;
  integer posts = 0;
  integer taps = 0;
  bit in_reset = 1'b0;
  bit watching = 1'b0;

  task automatic fail(input string message);
    errors = errors + 1;
    if (errors <= 20) begin
      $display("ERROR: %0t: %s", $time, message);
    end
  endtask

  // Output checks
  always @(negedge clk_i) begin
    if (watching) begin
      if ((^{fe_accept_o, post_valid_o, evt_valid_o, snap_valid_o, snap_cut_o}) === 1'bx) begin
        fail($sformatf(
             "control output unknown: accept %b post %b evt %b snap %b cut %b",
             fe_accept_o,
             post_valid_o,
             evt_valid_o,
             snap_valid_o,
             snap_cut_o
             ));
      end
      if ((^{count_o, fill_block_o, blk_void_o, blk_tag_o}) === 1'bx) begin
        fail($sformatf(
             "time base unknown: count %h block %h void %h", count_o, fill_block_o, blk_void_o));
      end
      if (post_valid_o === 1'b1 && (^post_o) === 1'bx) fail("post unknown");
      if (evt_valid_o === 1'b1 && (^evt_o) === 1'bx) fail("event unknown");
      if (snap_valid_o === 1'b1 && (^snap_o[TapIndexW-1:0]) === 1'bx) fail("tap index unknown");
      if (snap_valid_o === 1'b1 && (^snap_o) === 1'bx) begin
        fail($sformatf("tap sample unknown: %b", snap_o));
      end
    end

    if (in_reset) begin
      if (fe_accept_o !== 1'b0) fail("fe_accept_o not low in reset");
      if ({post_valid_o, evt_valid_o, snap_valid_o} !== 3'b000) fail("strobe in reset");
      if (count_o !== '0 || fill_block_o !== '0) fail("counter not cleared in reset");
      if (blk_void_o !== '0 || blk_tag_o !== '0) fail("tags or void flags not cleared in reset");
    end

    if (snap_valid_o === 1'b1) begin
      taps = taps + 1;
    end

    if (post_valid_o === 1'b1) begin
      if (post_o[PostW-1-:BlockW] !== BlockW'(posts) || post_o[0] !== 1'b0) begin
        fail($sformatf("post %h, expected block %0d without span", post_o, posts));
      end
      posts = posts + 1;
    end
  end

  // Front-end samples, counted when the next edge will take them
  task automatic fe_cycle(input bit valid);
    @(negedge fe_clk_i);
    fe_valid_i = valid;
    fe_i_i = 4'($urandom);
    fe_q_i = 4'($urandom);
    if (valid && fe_accept_o === 1'b1) begin
      accepted = accepted + 1;
    end
  endtask

  initial begin
    // Both resets from power-up, the core one released first
    #1;
    rst_ni = 1'b0;
    fe_rst_ni = 1'b0;
    repeat (2) @(negedge clk_i);
    watching = 1'b1;
    in_reset = 1'b1;
    repeat (3) fe_cycle(1'b1);
    in_reset = 1'b0;
    @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) fe_cycle(1'b1);
    fe_rst_ni = 1'b1;

    // Continuous samples, then a pause long enough for the FIFO to drain
    repeat (FeCycles) fe_cycle(1'b1);
    fe_cycle(1'b0);
    repeat (200) @(negedge clk_i);

    if (count_o !== 40'(accepted)) begin
      fail($sformatf("counter %0d after %0d samples", count_o, accepted));
    end
    if (posts != accepted / BlockSamples) begin
      fail($sformatf("%0d posts after %0d samples", posts, accepted));
    end
    if (taps != accepted / 4) begin
      fail($sformatf("%0d tap samples after %0d samples", taps, accepted));
    end
    $display("%0d samples, %0d posts, %0d taps, %0d errors", accepted, posts, taps, errors);
    if (errors == 0 && accepted > FeCycles - 10) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
