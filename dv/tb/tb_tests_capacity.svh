// CACHE CAPACITY
// The random mix with WriteStash on eight caching agents that hold three lines each,
// over a pool of 32 lines. A full agent evicts before it reads and a full target
// declines the offer, and the run fails unless both kinds of eviction and a decline
// for want of room were seen.
task automatic test_agent_capacity();
  int agents;
  mesh_defaults();
  agents = NUM_CA < 8 ? NUM_CA : 8;
  first_agent = $urandom_range(NUM_CA - agents, 0);
  last_agent = first_agent + agents - 1;
  if (!$test$plusargs("agent_cache_lines=")) agent_cache_lines = 3;
  weight_atomic = 1;
  weight_stash = 250;
  set_pool_random(32, 8);
  random_traffic(20000);
  drain();

  for (int a = first_agent; a <= last_agent; a++) void'(lines_held(a));
  $display("  agents %0d to %0d, %0d stash offers", first_agent, last_agent, stash_offers);
  if (capacity_write_backs == 0) fail("no WriteBack was sent to make room");
  if (capacity_evictions - capacity_write_backs == 0) fail("no Evict was sent to make room");
  if (capacity_declines == 0) fail("no stash target declined for want of room");
endtask

// TEST SELECTION
task automatic run_test_capacity(string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_agent_capacity": test_agent_capacity();
    default: found = 1'b0;
  endcase
endtask
