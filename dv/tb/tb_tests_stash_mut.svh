// STASH OFFERS BESIDE VICTIM SNOOPS
// Stash offers and victim snoops share the snoop engine's job input, which serves
// them in turn. Each round fills one set with shared lines, then sends a ReadShared
// that must take a victim there and a full-line WriteStash to a shared line of
// another set, offset cycles apart, so that over the sweep the victim's SnpInv job
// and the SnpStash offer wait in the same cycle. A second miss in the full set ends
// every round with a victim job, which leaves the next turn to the stash offers.
// Then another agent writes every line that went through the full set, and each
// copy still held elsewhere is loaded, so a victim whose SnpInv was lost leaves
// either a stale copy or a line locked for good.
task automatic test_stash_victim_turn();
  longint filled[$];
  int owners[$];
  int sharers[$];
  longint line, miss_line;
  longint touched[$];
  int set_full, set_stash, round, key_read, key_write, reader, target, writer;
  stash_expect_t e;
  string label;
  mesh_quiet_knobs();
  stash_knobs(1);
  round = 0;
  for (int pass = 0; pass < 2; pass++)
    for (int offset = -16; offset <= 4; offset++) begin
      set_full = (2 * round) % NUM_SETS;
      set_stash = (2 * round + 1) % NUM_SETS;
      round++;
      label = $sformatf("pass %0d, WriteStash %0d cycles after the ReadShared", pass, offset);

      fill_set(set_full, NUM_WAYS, filled, owners);
      line = line_in_set(set_stash);
      target = other_agent(-1);
      sharers.delete();
      sharers.push_back(other_agent(target));
      if (pass == 1) sharers.push_back(target);
      share_line(line, sharers);
      wait_quiet();

      miss_line = line_in_set(set_full);
      reader = other_agent(-1);
      stash_expect(io_agent(), line, target, '1, random_line(), 1, e);
      if (offset < 0) begin
        stash_start(e);
        wait_cycles(-offset);
        key_read = issue(reader, REQ_READ_SHARED, miss_line);
      end else begin
        key_read = issue(reader, REQ_READ_SHARED, miss_line);
        wait_cycles(offset);
        stash_start(e);
      end
      wait_done(key_read);
      stash_finish(e);
      stash_check(e, label);
      if (!reqs[key_read].got_data) fail($sformatf("%s: the ReadShared got no data", label));

      touched = filled;
      touched.push_back(miss_line);
      touched.push_back(line_in_set(set_full));
      run(other_agent(reader), REQ_READ_SHARED, touched[touched.size()-1], key_read);
      wait_quiet();

      foreach (touched[i]) begin
        writer = other_agent(-1);
        run(writer, REQ_READ_UNIQUE, touched[i], key_write);
        do_store(writer, touched[i]);
        for (int a = 0; a < NUM_CA; a++)
          if (a != writer && get_line(a, touched[i]).state != LST_I) do_load(a, touched[i]);
      end
      wait_quiet();
      if (test_over) break;
    end
endtask
