// Slave behaviour at the host and DRAM ports, included in the body of
// cbg_top_tests

  localparam int unsigned AwHoldCycles = 1200;

  // A host that takes every W beat of a burst but holds AWREADY low for
  // 1,200 cycles after each address is offered (+host_aw_hold=N sets
  // another count), while the data of Reads and their CQEs are written to it
  task aw_hold_host();
    int unsigned hold = AwHoldCycles;
    int unsigned after_all_data;
    void'($value$plusargs("host_aw_hold=%d", hold));
    env.bring_up(1);
    for (longint unsigned lba = 0; lba < 8; lba += 4) begin
      env.write_chunks(1, 1, lba,
                       '{unique_content(), unique_content(), unique_content(), unique_content()});
    end
    env.quiesce_and_check();

    after_all_data = env.host_axi.aw_after_all_data;
    env.host_axi.aw_delay = hold;
    env.host_axi.w_ready_percent = 100;
    env.read_chunks(1, 1, 0, 1);
    env.read_chunks(1, 1, 5, 2);
    env.wait_all_done();
    env.host_axi.aw_delay = 0;
    env.host_axi.w_ready_percent = 80;
    after_all_data = env.host_axi.aw_after_all_data - after_all_data;
    $display("test: %0d host write addresses taken after all their data, AWREADY held %0d cycles",
             after_all_data, hold);
    if (after_all_data == 0) begin
      failures++;
      $error("test: no host write address waited with all its data taken");
    end
    env.quiesce_and_check();
  endtask

  // DRAM that does the same while firmware cleans the cache: the line
  // write-backs of the clean each wait 1,200 cycles (+dram_aw_hold=N) for
  // AWREADY with their data taken
  task aw_hold_dram();
    int unsigned hold = AwHoldCycles;
    int unsigned after_all_data;
    int unsigned lines;
    content_t repeated = unique_content();
    void'($value$plusargs("dram_aw_hold=%d", hold));
    env.bring_up(1);

    // Dirty metadata: unique chunks, and one content stored four times
    for (longint unsigned lba = 0; lba < 8; lba += 4) begin
      env.write_chunks(1, 1, lba,
                       '{unique_content(), unique_content(), unique_content(), unique_content()});
    end
    env.write_chunks(1, 1, 8, '{repeated, repeated, repeated, repeated});
    env.wait_all_done();
    env.fw.set_fetch(1, 1);
    env.fw.wait_idle();

    lines = env.dram.line_writes;
    after_all_data = env.dram.aw_after_all_data;
    env.dram.aw_delay = hold;
    env.dram.w_ready_percent = 100;
    env.fw.clean();
    env.dram.aw_delay = 0;
    lines = env.dram.line_writes - lines;
    after_all_data = env.dram.aw_after_all_data - after_all_data;
    $display(
        "test: clean wrote back %0d lines, %0d addresses taken after all their data, AWREADY held %0d cycles",
        lines, after_all_data, hold);
    if (lines == 0 || after_all_data == 0) begin
      failures++;
      $error("test: no line write-back waited with all its data taken");
    end
    env.fw.set_fetch(1, 0);
    env.quiesce_and_check();
    read_back(1, 0, 12);
    env.quiesce_and_check();
  endtask
