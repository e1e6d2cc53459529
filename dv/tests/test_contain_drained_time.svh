// Trigger to drained with every outbound tag, every read slot and fenced reads of every other port
// waiting on the contained port
task automatic test_contain_drained_time();
  contain_fenced_run("contain_drained_time", 1);
endtask
