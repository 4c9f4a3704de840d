// Unit bench cycle engine

  // Directed code asks the engine process for one cycle, so the cycle body
  // is built once, in the bench's own engine_cycle task
  int unsigned step_requests;
  int unsigned steps_done;

  task automatic step();
    step_requests++;
    wait (steps_done == step_requests);
  endtask

  task automatic steps(int unsigned n);
    repeat (n) step();
  endtask

  initial begin
    step_requests = 0;
    steps_done = 0;
    forever begin
      wait (step_requests > steps_done);
      engine_cycle();
      steps_done++;
    end
  end
