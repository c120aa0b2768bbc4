task automatic test_random();
  fail("random traffic is not built yet");
endtask
