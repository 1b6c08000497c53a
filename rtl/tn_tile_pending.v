// Save and refill order of the depth buffer's sixteen blocks
//
// At a handover every 8x8-pixel block (16 words) of the depth buffer is
// pending until the old tile's words have been read out for the save and,
// in a reloading render, the new tile's words have landed. Blocks are saved
// one at a time, and a block's refill is asked for when its save starts.
// Each run of four words is read back once the save has read it. A test
// waiting on a pending block goes first, then the blocks that tn_rast names
// for the owner in the order named, then the rest in index order. A test's
// own word is free as soon as the save has read it, unless its bank of the
// block still waits for reload data.

module tn_tile_pending (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        msaa,
    input  wire        commit,
    input  wire        flush,
    input  wire        own_valid,
    input  wire [15:0] own_tile,
    input  wire        commit_save,
    input  wire        commit_reload,
    input  wire        last_save,
    input  wire [ 7:0] check_word,
    output wire        check_pending,
    input  wire [ 7:0] port_word,
    output wire        port_pending,
    input  wire        demand_valid,
    input  wire        hint_valid,
    input  wire [ 3:0] hint_block,
    input  wire        name_valid,
    output wire        name_ready,
    input  wire [ 3:0] name_block,
    input  wire [15:0] name_tile,
    input  wire [ 1:0] bank_busy,
    input  wire        save_room,
    output wire        save_read,
    output wire [ 7:0] save_word,
    output wire        sa_valid,
    input  wire        sa_ready,
    output wire [ 3:0] sa_block,
    output wire        fz_valid,
    input  wire        fz_ready,
    output wire [ 3:0] fz_block,
    input  wire [ 1:0] land_write,
    input  wire [ 7:0] land_word_even,
    input  wire [ 7:0] land_word_odd,
    input  wire [ 7:0] refill_word,
    output wire        refill_wait,
    output wire [15:0] block_pending,
    output wire        save_busy,
    output wire        fill_busy
);

  localparam integer NBLOCK = 16;
  localparam integer TILE_W = 16;
  localparam integer NAME_DEPTH = 8;
  localparam integer NAME_AW = 3;

  // block and offset of a word, and word of a block offset: 1x
  // {by, r, bx, c}, 4x {s, by, r, bx, c}
  /* verilator lint_off UNUSEDSIGNAL */
  // A block number and an offset each leave out the other's bits of the word.
  function [3:0] block_of;
    input mode;
    input [7:0] word;
    begin
      block_of = mode ? {word[7:6], word[5], word[2]} : {word[7:6], word[3:2]};
    end
  endfunction

  function [3:0] offset_of;
    input mode;
    input [7:0] word;
    begin
      offset_of = mode ? {word[4:3], word[1:0]} : {word[5:4], word[1:0]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [7:0] word_of;
    input mode;
    input [3:0] block;
    input [3:0] offset;
    begin
      word_of = mode ? {block[3:2], block[1], offset[3:2], block[0], offset[1:0]} :
          {block[3:2], offset[3:2], block[1:0], offset[1:0]};
    end
  endfunction

  // lowest set bit
  function [3:0] lowest;
    input [NBLOCK-1:0] set;
    integer index;
    begin
      lowest = 4'd0;
      for (index = NBLOCK - 1; index >= 0; index = index - 1) begin
        if (set[index]) begin
          lowest = index[3:0];
        end
      end
    end
  endfunction

  reg [NBLOCK-1:0] save_pend_q;
  reg [NBLOCK-1:0] fill_even_q;
  reg [NBLOCK-1:0] fill_odd_q;
  reg [NBLOCK-1:0] fetch_left_q;
  reg reload_q;
  reg demand_valid_q;
  reg [3:0] demand_q;
  reg save_on_q;
  reg [3:0] save_block_q;
  reg [3:0] save_offset_q;

  // Pending lookup for the test in stage 1 and the release test at the
  // port. The save reads a block in offset order, so every offset below its
  // own has left the buffer.
  wire [3:0] check_block = block_of(msaa, check_word);
  wire [3:0] check_offset = offset_of(msaa, check_word);
  wire check_read = save_on_q && (save_block_q == check_block) && (save_offset_q > check_offset);
  assign check_pending = (save_pend_q[check_block] && !check_read) ||
      (check_word[0] ? fill_odd_q[check_block] : fill_even_q[check_block]);

  wire [3:0] port_block = block_of(msaa, port_word);
  wire [3:0] port_offset = offset_of(msaa, port_word);
  wire port_read = save_on_q && (save_block_q == port_block) && (save_offset_q > port_offset);
  assign port_pending = (save_pend_q[port_block] && !port_read) ||
      (port_word[0] ? fill_odd_q[port_block] : fill_even_q[port_block]);

  // The block a held test waits on, or else the block of the test waiting
  // at a port, which is known in the clock of a handover.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demand_valid_q <= 1'b0;
      demand_q       <= 4'd0;
    end else if (demand_valid) begin
      demand_valid_q <= 1'b1;
      demand_q       <= check_block;
    end else if (hint_valid) begin
      demand_valid_q <= 1'b1;
      demand_q       <= hint_block;
    end else if (commit) begin
      demand_valid_q <= 1'b0;
    end
  end

  // Names from tn_rast, in the order named. A name for a tile that does not
  // own the buffer yet waits at the head for its handover. One for the tile
  // that owned it before is dropped, since that tile's blocks are all done.
  reg [NAME_AW:0] name_count_q;
  reg [NAME_AW-1:0] name_wr_q;
  reg [NAME_AW-1:0] name_rd_q;
  reg [3:0] name_block_q[0:NAME_DEPTH-1];
  reg [TILE_W-1:0] name_tile_q[0:NAME_DEPTH-1];
  reg prev_valid_q;
  reg [TILE_W-1:0] prev_tile_q;

  wire name_any = (name_count_q != {(NAME_AW + 1) {1'b0}});
  wire [3:0] head_block = name_block_q[name_rd_q];
  wire [TILE_W-1:0] head_tile = name_tile_q[name_rd_q];
  wire head_own = name_any && own_valid && (head_tile == own_tile);
  wire head_old = name_any && prev_valid_q && (head_tile == prev_tile_q);

  assign name_ready = (name_count_q != NAME_DEPTH[NAME_AW:0]);
  wire name_push = name_valid && name_ready;
  wire name_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      name_count_q <= {(NAME_AW + 1) {1'b0}};
      name_wr_q    <= {NAME_AW{1'b0}};
      name_rd_q    <= {NAME_AW{1'b0}};
      prev_valid_q <= 1'b0;
      prev_tile_q  <= {TILE_W{1'b0}};
    end else if (flush) begin
      name_count_q <= {(NAME_AW + 1) {1'b0}};
      name_wr_q    <= {NAME_AW{1'b0}};
      name_rd_q    <= {NAME_AW{1'b0}};
      prev_valid_q <= 1'b0;
    end else begin
      name_count_q <= name_count_q + {{NAME_AW{1'b0}}, name_push} - {{NAME_AW{1'b0}}, name_pop};
      if (name_push) begin
        name_wr_q <= name_wr_q + 1'b1;
      end
      if (name_pop) begin
        name_rd_q <= name_rd_q + 1'b1;
      end
      if (commit) begin
        prev_valid_q <= own_valid;
        prev_tile_q  <= own_tile;
      end
    end
  end

  always @(posedge clk) begin
    if (name_push) begin
      name_block_q[name_wr_q] <= name_block;
      name_tile_q[name_wr_q]  <= name_tile;
    end
  end

  // Save reads, one word per clock on a bank the pipeline leaves free. The
  // next block is chosen in the clock of the last read, so blocks follow
  // each other without a gap.
  assign save_word = word_of(msaa, save_block_q, save_offset_q);
  assign save_read = save_on_q && save_room && !bank_busy[save_word[0]];
  wire save_end = save_read && (save_offset_q == 4'hF);
  wire [NBLOCK-1:0] save_left = save_pend_q &
      ~(save_on_q ? ({{(NBLOCK - 1) {1'b0}}, 1'b1} << save_block_q) : {NBLOCK{1'b0}});
  wire save_free = !save_on_q || save_end;

  assign sa_valid = save_free && (save_left != {NBLOCK{1'b0}});
  assign sa_block = (demand_valid_q && save_left[demand_q]) ? demand_q :
      (head_own && save_left[head_block]) ? head_block : lowest(
      save_left
  );
  wire save_start = sa_valid && sa_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      save_on_q     <= 1'b0;
      save_block_q  <= 4'd0;
      save_offset_q <= 4'd0;
    end else begin
      if (save_start) begin
        save_on_q     <= 1'b1;
        save_block_q  <= sa_block;
        save_offset_q <= 4'd0;
      end else if (save_end) begin
        save_on_q <= 1'b0;
      end else if (save_read) begin
        save_offset_q <= save_offset_q + 4'd1;
      end
    end
  end

  // fetch requests, in the same order
  assign fz_valid = (fetch_left_q != {NBLOCK{1'b0}});
  assign fz_block = (demand_valid_q && fetch_left_q[demand_q]) ? demand_q :
      (head_own && fetch_left_q[head_block]) ? head_block : lowest(
      fetch_left_q
  );
  wire fetch_take = fz_valid && fz_ready;

  // A name leaves once its block has nothing left to choose, which in a
  // reloading render is when its fetch has been taken, since the fetch is
  // asked for in the clock the save starts. A commit in this clock can still
  // make the head's block pending, so it waits.
  assign name_pop = !commit && ((head_own && !save_left[head_block] && !fetch_left_q[head_block]) ||
      (head_old && !head_own));

  // A refill run is read only once the save has read the run's last word.
  // Words of a block are saved in offset order, the order its beats arrive.
  wire [3:0] refill_block = block_of(msaa, refill_word);
  wire refill_read = save_on_q && (save_block_q == refill_block) && (save_offset_q > offset_of(
      msaa, refill_word
  ));
  assign refill_wait = save_pend_q[refill_block] && !refill_read;

  // pending bits
  wire [3:0] land_block_even = block_of(msaa, land_word_even);
  wire [3:0] land_block_odd = block_of(msaa, land_word_odd);

  // the last word of a block in each bank, in landing order
  wire land_last_even = (msaa ? land_word_even[4:3] : land_word_even[5:4]) == 2'd3 &&
      land_word_even[1];
  wire land_last_odd = (msaa ? land_word_odd[4:3] : land_word_odd[5:4]) == 2'd3 && land_word_odd[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      save_pend_q  <= {NBLOCK{1'b0}};
      fill_even_q  <= {NBLOCK{1'b0}};
      fill_odd_q   <= {NBLOCK{1'b0}};
      fetch_left_q <= {NBLOCK{1'b0}};
      reload_q     <= 1'b0;
    end else if (commit) begin
      save_pend_q  <= {NBLOCK{commit_save}};
      fill_even_q  <= {NBLOCK{commit_reload}};
      fill_odd_q   <= {NBLOCK{commit_reload}};
      fetch_left_q <= {NBLOCK{commit_reload && !commit_save}};
      reload_q     <= commit_reload;
    end else if (last_save) begin
      save_pend_q <= {NBLOCK{1'b1}};
      reload_q    <= 1'b0;
    end else begin
      if (save_end) begin
        save_pend_q[save_block_q] <= 1'b0;
      end
      if (fetch_take) begin
        fetch_left_q[fz_block] <= 1'b0;
      end
      if (save_start && reload_q) begin
        fetch_left_q[sa_block] <= 1'b1;
      end
      if (land_write[0] && land_last_even) begin
        fill_even_q[land_block_even] <= 1'b0;
      end
      if (land_write[1] && land_last_odd) begin
        fill_odd_q[land_block_odd] <= 1'b0;
      end
    end
  end

  assign block_pending = save_pend_q | fill_even_q | fill_odd_q;
  assign save_busy = (save_pend_q != {NBLOCK{1'b0}});
  assign fill_busy = (fill_even_q != {NBLOCK{1'b0}}) || (fill_odd_q != {NBLOCK{1'b0}});

endmodule
