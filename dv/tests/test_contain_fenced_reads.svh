// Containment while every other port holds peer reads for the contained port behind fenced writes
task automatic test_contain_fenced_reads();
  contain_fenced_run("contain_fenced_reads", 0);
endtask
