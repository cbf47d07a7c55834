// CL PHASE REQUESTS
task automatic test_cl_phase(int seed);
  fail("cl_phase is not written");
endtask

task automatic test_cl_late(int seed);
  fail("cl_late is not written");
endtask
