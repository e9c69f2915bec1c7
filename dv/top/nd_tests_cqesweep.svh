// CQE addresses and MSI-X bounds where three Read responses meet two Flush dones

localparam int SWEEP_SPAN = 4;  // largest gap between the two Flush dones
localparam int SWEEP_MESSAGES = TRIO_READS + 2;

// Six pairs, each CQ on its own vector and coalescing off. The Reads go on SQs
// 1 to 3 and the Flushes on SQs 4 and 5, so every CQE of a meeting raises a
// message of its own vector.
//
// The model times each message from the CQE write response of its vector and
// picks the bound from the CQE responses it has seen on the host B channel. A
// response that comes while no message is owed, four or more cycles after the
// previous one, opens a new period. When the message appears, a period of one
// response so far gets the idle bound of 4, one whose responses all came two
// or more cycles apart gets 6, and any other gets 2n + 9 over its n vectors.
// Most meetings put their five responses in one period, some of them a cycle
// apart, so most messages get 2n + 9.
task automatic test_cqe_sweep();
  int latencies[2] = '{1, 3};
  int read_sqs[TRIO_READS] = '{1, 2, 3};
  int flush_sqs[2] = '{4, 5};
  u64 lba = 64'h42_0000;
  int unsigned messages_before;
  int unsigned late_before;
  int unsigned messages;
  int unsigned timed;
  int unsigned messages_late;
  max_cycles = 1_000_000;
  host_mem.hold_data_b = 1;
  boot();
  create_io_queues(6, 16, 16);

  // counting starts once the admin messages are out
  while (!model.idle()) @(posedge clk);
  repeat (200) @(posedge clk);
  model.stat_cqe_aw.clear();
  model.stat_msix_aw.clear();
  model.stat_msix_burst.clear();
  messages_before = model.msix_checked;
  late_before = model.msix_late;
  trio_count = 0;
  trio_reads = 0;
  trio_in_a_row = 0;
  trio_late = 0;
  trio_at_nine = 0;

  // either Flush first, dones at most 4 apart
  foreach (latencies[l])
    for (int a = TRIO_FIRST; a <= TRIO_LAST; a++)
      for (int b = a - SWEEP_SPAN; b <= a + SWEEP_SPAN; b++)
        if (b >= TRIO_FIRST && b <= TRIO_LAST)
          cqe_trio_meeting("cqe_sweep", latencies[l], read_sqs, flush_sqs, a, b, lba);
  host_mem.hold_data_b = 0;
  settle();

  // figures
  messages = model.msix_checked - messages_before;
  timed = model.stat_msix_aw.count + model.stat_msix_burst.count;
  messages_late = model.msix_late - late_before;
  model.report();
  $display(
      "FIGURE cqe_sweep: worst %0d cycles from a Read's last data B to its CQE address over %0d meetings (%0d Reads, %0d meetings with the three responses in consecutive cycles), %0d at 9, %0d over %0d",
      trio_worst, trio_count, trio_reads, trio_in_a_row, trio_at_nine, trio_late, TRIO_CQE_BOUND);
  $display("FIGURE cqe_sweep worst case: %s", trio_worst_case);
  $display(
      "FIGURE cqe_sweep: %0d MSI-X, worst %0d cycles at the idle and paced bounds (%0d timed), worst %0d in faster bursts (%0d timed, bound up to %0d), %0d past their bound",
      messages, model.stat_msix_aw.max_value, model.stat_msix_aw.count,
      model.stat_msix_burst.max_value, model.stat_msix_burst.count, model.stat_msix_burst.target,
      messages_late);

  // checks
  expect_true(model.stat_cqe_aw.count == trio_reads, $sformatf(
              "cqe_sweep: the model timed %0d CQE addresses of %0d Reads",
              model.stat_cqe_aw.count,
              trio_reads
              ));
  expect_true(messages == SWEEP_MESSAGES * trio_count && timed == messages, $sformatf(
              "cqe_sweep: %0d MSI-X seen and %0d timed, %0d expected",
              messages,
              timed,
              SWEEP_MESSAGES * trio_count
              ));
  expect_true(trio_late == 0, $sformatf(
              "cqe_sweep: %0d of %0d Reads over %0d cycles", trio_late, trio_reads, TRIO_CQE_BOUND
              ));
  expect_true(messages_late == 0, $sformatf(
              "cqe_sweep: %0d of %0d MSI-X over their bound", messages_late, messages));
endtask

task automatic run_cqesweep_test(string name, output bit found);
  found = 1;
  case (name)
    "cqe_sweep": test_cqe_sweep();
    default: found = 0;
  endcase
endtask
