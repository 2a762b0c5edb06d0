module rdm_demap_sync_tb;

  string test;
  int    result;

  rdm_demap_sync_golay_check u_golay ();
  rdm_demap_sync_frame_check u_frames ();

  // watchdog
  initial begin
    #4000000;
    $fatal(1, "watchdog expired");
  end

  initial begin
    if (!$value$plusargs("test=%s", test)) begin
      test = "golay";
    end
    result = 1;
    u_golay.idle();
    u_frames.idle();
    if (test == "golay") begin
      u_golay.run(result);
    end else begin
      u_frames.run(test, result);
    end
    if (result != 0) begin
      $fatal(1, "TEST FAILED (%0d errors)", result);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
