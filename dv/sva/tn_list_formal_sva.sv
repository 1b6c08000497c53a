// Chunk ownership in tn_list, also the owned task of dv/formal/list.sby

// The checker samples rst_n in disable iff, which Verilator reports as a
// synchronous use of the design's asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module tn_list_formal_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        ax_bin_start,
    input logic        ax_bin_resume,
    input logic        lt_alloc,
    input logic [23:0] top_less_one,
    input logic [ 2:0] lt_word_valid,
    input logic [71:0] lt_word_granule
);

  // The tail cache writes list words only into chunks taken in this pass. The
  // record of chunks moves on the falling edge, when this clock's allocation
  // is settled, and leaves a flag for the next rising edge.
  bit   chunk_taken [logic [23:0]];
  logic words_owned;

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_taken.delete();
      words_owned <= 1'b1;
    end else if (ax_bin_start || ax_bin_resume) begin
      chunk_taken.delete();
      words_owned <= 1'b1;
    end else begin
      automatic logic owned = 1'b1;
      if (lt_alloc) chunk_taken[top_less_one] = 1'b1;
      for (int w = 0; w < 3; w++) begin
        if (lt_word_valid[w]) owned = owned && chunk_taken.exists(lt_word_granule[24*w+:24]);
      end
      words_owned <= owned;
    end
  end

  a_chunk_written_owned :
  assert property (@(posedge clk) disable iff (!rst_n || ax_bin_start || ax_bin_resume) words_owned)
  else $error("list word written into a chunk not taken in this pass");

endmodule
/* verilator lint_on SYNCASYNCNET */

bind tn_list tn_list_formal_sva u_formal_sva (.*);
