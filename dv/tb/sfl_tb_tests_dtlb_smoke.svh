  // -------------------------------------------------------------------------
  // DTLB smoke: Sv39 traffic through 4 KiB pages and a 2 MiB superpage
  // -------------------------------------------------------------------------

  // Pages are mapped one to one. Every leaf starts with A and D clear, so the
  // run needs walks, speculative A updates and D updates at the ROB head. A
  // load a few bytes below a store, or one that crosses a page, can reach the
  // unmapped pages next to the regions. The walker is therefore the core
  // model's translation reference, which expects the page fault of each part.
  task dtlb_smoke();
    logic [41:0] lines[$];
    sfl_tb_random_stimulus stimulus;
    sfl_tb_walker walker;
    pte_flags_t clean = '{d: 1'b0, a: 1'b0, g: 1'b0, u: 1'b0, x: 1'b0, w: 1'b1, r: 1'b1, v: 1'b1};
    int unsigned dirty_pages;
    int unsigned accessed_pages;

    new_env();
    walker = xlate_setup(0, SATP_SV39, PRIV_S, 16'h1);
    region(42'h200_8000, 48, 1, lines);
    region(42'h200_8000 + 42'd128, 16, 128, lines);
    region(42'h201_8000, 16, 128, lines);

    // Map 4 KiB leaves over the first two regions and a 2 MiB global leaf over the third
    for (int page = 0; page < 40; page++) begin
      logic [63:0] va = 64'h8020_0000 + 64'(page) * 64'h1000;
      walker.map(va, 44'(va[47:12]), 0, clean, SATP_SV39);
    end
    clean.g = 1'b1;
    walker.map(64'h8060_0000, 44'h8_0600, 1, clean, SATP_SV39);

    stimulus = random_source(lines, 4000);
    stimulus.fence_pct = 1;
    env.cores[0].knobs.kill_pct = 1;
    env.l2.line_pool = lines;
    walker.ready_stall_pct = 25;
    walker.latency = 12;
    env.cores[0].knobs.issue_idle_pct = 25;
    env.cores[0].knobs.dispatch_idle_pct = 25;
    env.cores[0].knobs.commit_idle_pct = 25;

    sfl_tb_log::info("dtlb_smoke: Sv39 random traffic with walks and A/D updates");
    start();
    run_stimulus(0, stimulus);
    env.wait_quiet(100, 20000);

    // Split accesses at the edges of the mapped pages, each part translated on its own. A random
    // misprediction could drop one of them for a new path, so mispredictions are turned off here.
    begin
      sfl_tb_list_stimulus list = new();
      int unsigned trapped_before = env.cores[0].trapped_ops.size();
      env.cores[0].knobs.kill_pct = 0;
      void'(list.load(64'h805f_ffff, SIZE_D, 0));
      void'(list.store(64'h805f_fffd, SIZE_W, 0, 0));
      void'(list.load(64'h801f_fffe, SIZE_W, 0));
      void'(list.load(64'h8022_7ffb, SIZE_D, 0));
      void'(list.store(64'h8022_7fff, SIZE_H, 0, 0));
      void'(list.load(64'h8020_0ffd, SIZE_D, 0));
      void'(list.load(64'h805f_ffff, SIZE_B, 0));
      run_stimulus(0, list);
      env.wait_quiet(100, 20000);
      sfl_tb_log::info($sformatf("dtlb_smoke: %0d of 7 split accesses at the page edges trapped",
                                 env.cores[0].trapped_ops.size() - trapped_before));
      if (env.cores[0].trapped_ops.size() - trapped_before != 6)
        sfl_tb_log::error($sformatf("dtlb_smoke: %0d split accesses at the page edges trapped, expected 6",
                                    env.cores[0].trapped_ops.size() - trapped_before));
    end

    // Check the walker's view: every page touched has A set, and some have D set
    for (int page = 0; page < 40; page++) begin
      logic [63:0] va = 64'h8020_0000 + 64'(page) * 64'h1000;
      logic [63:0] pte = walk_leaf(va, 0);
      if (pte[6]) accessed_pages++;
      if (pte[7]) dirty_pages++;
      if (pte[7] && !pte[6]) sfl_tb_log::error($sformatf("dtlb_smoke: page %h has D without A", va));
    end
    sfl_tb_log::info($sformatf("dtlb_smoke: %0d walks, %0d pages accessed, %0d pages dirty, %0d ops trapped",
                               walker.walks, accessed_pages, dirty_pages, env.cores[0].trapped_ops.size()));
    if (walker.walks == 0 || accessed_pages == 0 || dirty_pages == 0)
      sfl_tb_log::error("dtlb_smoke: translation was not exercised");
    finish_run();
  endtask

  // Read the leaf PTE that maps va at the given level, from the root down
  function logic [63:0] walk_leaf(logic [63:0] va, int level);
    logic [43:0] table_ppn = env.walkers[0].root_ppn;
    logic [63:0] pte = '0;
    for (int l = 2; l >= level; l--) begin
      pte = env.walkers[0].read_pte(table_ppn, sfl_tb_walker::vpn_part(va, l));
      table_ppn = pte[53:10];
    end
    return pte;
  endfunction
