// PROTOCOL COUNTEREXAMPLES
task automatic test_protocol();
  test_error("no protocol counterexample is turned into a top-level test yet");
endtask
