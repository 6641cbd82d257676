// Independent and shared streams on every block

task automatic test_blocks_streams(bit debug, string name);
  tb_note($sformatf("%0d blocks on streams of their own from %s, %s mode", Blocks, name,
                    debug ? "debug" : "operating"));
  blocks_load(name);
  for (int unsigned block = 0; block < Blocks; block++) block_start(block, null, debug);
  blocks_finish();

  // Check every block decoded a stream of its own
  for (int unsigned block = 0; block < Blocks; block++) begin
    kao_tb_sb board = block_sb[block];
    if (board.windows[0].size() < 5 || board.windows[1].size() < 5) begin
      tb_error($sformatf("block %0d: only %0d X and %0d Z windows", block,
                         board.windows[0].size(), board.windows[1].size()));
    end
    if (board.mismatches != 0) tb_error($sformatf("block %0d: %0d windows differ from the model",
                                                  block, board.mismatches));
  end
endtask

// Compare the frames of two blocks window by window, skipping windows that either block cut
function automatic int unsigned compare_block_frames(int unsigned first, int unsigned second,
                                                     output int unsigned cut);
  kao_tb_sb left = block_sb[first];
  kao_tb_sb right = block_sb[second];
  int unsigned compared = 0;
  cut = 0;
  for (int unsigned basis = 0; basis < Bases; basis++) begin
    if (left.windows[basis].size() != right.windows[basis].size()) begin
      tb_error($sformatf("basis %0d: block %0d gave %0d windows, block %0d gave %0d", basis, first,
                         left.windows[basis].size(), second, right.windows[basis].size()));
      continue;
    end
    foreach (left.windows[basis][k]) begin
      kao_tb_window one = left.windows[basis][k];
      kao_tb_window other = right.windows[basis][k];
      if (one.beats[0][28:27] != 0 || other.beats[0][28:27] != 0) begin
        cut++;
        continue;
      end
      compared++;
      if (one.beats.size() != other.beats.size()) begin
        tb_error($sformatf("basis %0d window %0d: %0d beats in block %0d, %0d in block %0d", basis,
                           k, one.beats.size(), first, other.beats.size(), second));
        continue;
      end
      foreach (one.beats[index]) begin
        if (one.beats[index] !== other.beats[index] || one.users[index] !== other.users[index]) begin
          tb_error($sformatf("basis %0d window %0d beat %0d: 0x%08h in block %0d, 0x%08h in block %0d",
                             basis, k, index, one.beats[index], first, other.beats[index], second));
          break;
        end
      end
    end
  end
  return compared;
endfunction

task automatic test_blocks_same_stream();
  int unsigned compared;
  int unsigned cut;
  tb_note("the stream of block 0 in every block, started together");
  blocks_load("blocks_streams");
  for (int unsigned block = 1; block < Blocks; block++) block_case[block] = block_case[0];
  for (int unsigned block = 0; block < Blocks; block++) block_start(block);
  blocks_finish();

  // Check every block gave the decisions and frames of block 0
  for (int unsigned block = 1; block < Blocks; block++) begin
    compared = compare_block_frames(0, block, cut);
    tb_note($sformatf("block %0d: %0d windows equal to block 0, %0d cut windows skipped", block,
                      compared, cut));
    if (compared == 0) tb_error($sformatf("block %0d: no uncut window to compare", block));
  end
endtask

// Rounds a block has had accepted so far
function automatic int unsigned block_rounds(int unsigned block);
  return block_sb[block].accepted_rounds;
endfunction

task automatic wait_block_rounds(int unsigned block, int unsigned rounds);
  while (block_rounds(block) < rounds && block_play[block]) @(posedge clk_i);
endtask

task automatic test_blocks_staggered();
  int unsigned late = Blocks > 2 ? 2 : Blocks - 1;
  int unsigned restarted = Blocks > 1 ? 1 : 0;
  logic [Blocks-1:0] started = '0;
  blocks_load("blocks_streams");

  // Start blocks 0 and 1, then block 2 while they run
  block_start(0);
  started[0] = 1;
  if (restarted != 0) begin
    block_start(restarted);
    started[restarted] = 1;
  end
  wait_block_rounds(0, 20);
  if (late != 0 && late != restarted) begin
    tb_note($sformatf("block %0d starts at round %0d of block 0", late, block_rounds(0)));
    block_start(late);
    started[late] = 1;
  end

  // Stop block 1 in mid-traffic, check its own run, and start it again
  wait_block_rounds(restarted, 40);
  tb_note($sformatf("block %0d stopped at round %0d", restarted, block_rounds(restarted)));
  block_source[restarted].abort = 1;
  block_wait_stream(restarted);
  block_stop(restarted);
  block_wait_drained(restarted);
  block_check(restarted);
  check_block_cycles(restarted);
  tb_note($sformatf("block %0d drained after %0d cycles of its own run, starting again", restarted,
                    block_idle_cycle[restarted] - block_run_cycle[restarted]));
  block_start(restarted);

  // Start the remaining blocks late, then finish every block
  for (int unsigned block = 0; block < Blocks; block++) begin
    if (!started[block]) begin
      wait_cycles(3 * RoundCycles);
      block_start(block);
      started[block] = 1;
    end
  end
  blocks_finish(started);
  for (int unsigned block = 0; block < Blocks; block++) check_block_cycles(block);
endtask

// The smoke test of block 0 on the last block, the other blocks idle
task automatic test_smoke_last_block();
  int unsigned block = last_block();
  logic [Blocks-1:0] started = '0;
  kao_tb_sb board;
  blocks_load_case("bb72_x");
  tb_note($sformatf("smoke test on block %0d alone", block));
  block_start(block, null, 1);
  started[block] = 1;
  blocks_finish(started);
  board = block_sb[block];
  if (board.windows[0].size() < 5 || board.windows[1].size() < 5) begin
    tb_error($sformatf("block %0d: only %0d X and %0d Z windows", block, board.windows[0].size(),
                       board.windows[1].size()));
  end
  if (board.count_converged == 0) tb_error("no window converged");
endtask
