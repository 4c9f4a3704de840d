// Multi-hart, litmus, program replay and error tests

class sfl_tb_mh_tests;
  // Run the named test if it is one of these; known is cleared otherwise
  static task run(sfl_tb_tests tests, output bit known);
    known = 1;
    case (tests.name)
      "tb_axioms_check": begin
        sfl_tb_axioms_check check = new();
        check.run();
        if (sfl_tb_log::errors != 0)
          $display("TEST FAILED: tb_axioms_check: %0d errors, first at %s", sfl_tb_log::errors, sfl_tb_log::first_error);
        else $display("TEST PASSED");
        $finish;
      end
      "litmus_mp", "litmus_sb", "litmus_lb", "litmus_iriw", "litmus_2p2w", "litmus_corr",
      "litmus_mp_atomic", "litmus_sb_atomic", "litmus_lb_atomic", "litmus_iriw_atomic", "litmus_2p2w_atomic",
      "litmus_corr_atomic": begin
        string shape = tests.name.substr(7, tests.name.len() - 1);
        bit atomic = 0;
        sfl_tb_litmus litmus;
        if (shape.len() > 7 && shape.substr(shape.len() - 7, shape.len() - 1) == "_atomic") begin
          atomic = 1;
          shape = shape.substr(0, shape.len() - 8);
        end
        if (shape == "2p2w") shape = "2+2w";
        litmus = new(tests, shape);
        litmus.run(atomic);
      end
      "replay": begin
        sfl_tb_replay replay = new(tests);
        replay.run();
      end
      default: begin
        sfl_tb_error_tests errors = new(tests);
        sfl_tb_protocol_tests protocol = new(tests);
        errors.run(tests.name, known);
        if (!known) protocol.run(tests.name, known);
      end
    endcase
  endtask
endclass
