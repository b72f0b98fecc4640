  // EVENT PATH UNDER RECOVERY
  task run_event_lock_test(output bit known);
    known = 1;
    case (test_name)
      default: known = 0;
    endcase
  endtask
