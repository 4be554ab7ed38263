// customer targets in clk cycles
function int latency_target();
  return lanes == 2 ? 180_000 : 300_000;
endfunction

function int per_prn_target();
  return lanes == 2 ? 115_000 : 220_000;
endfunction

localparam int TARGET_JOBS = 32;
localparam int IDLE_WINDOW = 10_000;
localparam int ENABLE_PERCENT = 105;

// one start and one commit per case job, in job order, and each commit equal to the model's record
function bit jobs_measured();
  int unsigned e0, e1, e2, e3;
  bit ok;
  ok = 1'b1;
  if (tb_measure_pkg::units == 0) begin
    fail("the measurement monitor is not bound into the design");
    return 1'b0;
  end
  check(case_jobs.size() > 0, "the case queues no job");
  check(tb_measure_pkg::starts.size() == case_jobs.size(), $sformatf(
        "%0d job starts seen at the sequencer for %0d jobs",
        tb_measure_pkg::starts.size(),
        case_jobs.size()
        ));
  check(tb_measure_pkg::commits.size() == case_jobs.size(), $sformatf(
        "%0d record commits seen at the result FIFO for %0d jobs",
        tb_measure_pkg::commits.size(),
        case_jobs.size()
        ));
  if (tb_measure_pkg::starts.size() != case_jobs.size() ||
      tb_measure_pkg::commits.size() != case_jobs.size() || case_jobs.size() == 0)
    return 1'b0;
  foreach (case_jobs[i]) begin
    void'(tb_job_record(case_jobs[i], e0, e1, e2, e3));
    if (tb_measure_pkg::starts[i].seq != int'(e0[31:24])) begin
      fail($sformatf("job start %0d carries seq %0d, the job has seq %0d", i,
                     tb_measure_pkg::starts[i].seq, e0[31:24]));
      ok = 1'b0;
    end
    if (tb_measure_pkg::commits[i].word[0] != e0 || tb_measure_pkg::commits[i].word[1] != e1 ||
        tb_measure_pkg::commits[i].word[2] != e2 || tb_measure_pkg::commits[i].word[3] != e3) begin
      fail($sformatf(
           "record commit %0d: %08h %08h %08h %08h, model %08h %08h %08h %08h",
           i,
           tb_measure_pkg::commits[i].word[0],
           tb_measure_pkg::commits[i].word[1],
           tb_measure_pkg::commits[i].word[2],
           tb_measure_pkg::commits[i].word[3],
           e0,
           e1,
           e2,
           e3
           ));
      ok = 1'b0;
    end
  end
  return ok;
endfunction

// the model's record of a case job shows that the fine step ran, with every candidate for a timing figure
function void expect_fine_step(int job, bit all_candidates = 1'b0);
  int unsigned e0, e1, e2, e3;
  void'(tb_job_record(job, e0, e1, e2, e3));
  check(!e0[17] && record_kind(e0) <= int'(KIND_MISS), $sformatf(
        "job seq %0d: the model's record %08h shows no fine step, the case does not measure what it should",
        e0[31:24],
        e0
        ));
  if (all_candidates)
    check(tb_job_candidates(job) == cfg_candidates, $sformatf(
          "job seq %0d: the model verifies %0d candidates, not the %0d of CANDIDATES, so the figure is not the longest",
          e0[31:24], tb_job_candidates(job), cfg_candidates));
endfunction

task test_latency();
  longint figure;
  tb_measure_pkg::clear_events();
  test_case();
  if (!jobs_measured()) return;
  foreach (case_jobs[i]) begin
    expect_fine_step(case_jobs[i], 1'b1);
    figure = tb_measure_pkg::commits[i].cycle - tb_measure_pkg::starts[i].cycle;
    $display("tb: measure latency on %s: job seq %0d, %0d candidates, %0d cycles from job start to record commit, target %0d",
             build, tb_measure_pkg::starts[i].seq, tb_job_candidates(case_jobs[i]), figure, latency_target());
    check(figure <= latency_target(), $sformatf(
          "latency of job seq %0d is %0d cycles, above the target of %0d",
          tb_measure_pkg::starts[i].seq,
          figure,
          latency_target()
          ));
  end
endtask

task test_throughput();
  int count;
  longint span;
  longint interval;
  real per_prn;
  string version;
  tb_measure_pkg::clear_events();
  test_case();
  if (!jobs_measured()) return;
  count = case_jobs.size();
  foreach (case_jobs[i]) expect_fine_step(case_jobs[i], 1'b1);
  check(count >= 2, $sformatf("a throughput run needs at least two jobs, the case has %0d", count));
  span = tb_measure_pkg::commits[count-1].cycle - tb_measure_pkg::starts[0].cycle;
  per_prn = real'(span) / count;
  version = count == TARGET_JOBS ? "" : $sformatf(
      " (short version, %0d jobs instead of %0d)", count, TARGET_JOBS);
  $display("tb: measure throughput on %s%s: %0d jobs, %0d cycles from the first job start to the last record commit, %.1f cycles per PRN, target %0d",
           build, version, count, span, per_prn, per_prn_target());
  if (count >= 2) begin
    interval = (tb_measure_pkg::starts[count-1].cycle - tb_measure_pkg::starts[0].cycle) / (count - 1);
    $display("tb: measure throughput on %s: %0d cycles between job starts on average (information)",
             build, interval);
  end
  check(per_prn <= real'(per_prn_target()), $sformatf(
        "%.1f cycles per PRN over %0d jobs, above the target of %0d", per_prn, count, per_prn_target()));
endtask

// IDLE_WINDOW cycles in which no gate may be enabled, with register and code RAM traffic
task idle_window(string when);
  logic [31:0] status;
  longint start;
  read_status(status);
  check(!status[0] && status[1] && !status[2] && status[13:8] == 0, $sformatf(
        "%s: STATUS 0x%08h, the idle window needs the capture idle and no job", when, status));
  tb_measure_pkg::clear_idle();
  tb_measure_pkg::idle_watch = 1'b1;
  start = vif.cycle;
  load_slot(code_slots - 1, 31);
  write_config(REG_IF_STEP, cfg_if_step);
  while (tb_measure_pkg::idle_cycles < IDLE_WINDOW && vif.cycle - start < 2 * IDLE_WINDOW) begin
    read_status(status);
    check(!status[0] && !status[2], $sformatf("%s: STATUS 0x%08h in the idle window", when, status));
    clocks(500);
  end
  tb_measure_pkg::idle_watch = 1'b0;
  if (tb_measure_pkg::idle_cycles < IDLE_WINDOW)
    fail($sformatf("%s: the idle window was observed for %0d of %0d cycles", when,
                   tb_measure_pkg::idle_cycles, IDLE_WINDOW));
  $display("tb: measure idle power on %s %s: %0d cycles watched, %0d with a clock enable high%s",
           build, when, tb_measure_pkg::idle_cycles, tb_measure_pkg::idle_enabled,
           tb_measure_pkg::idle_enabled == 0 ? "" : {", first ", tb_measure_pkg::idle_first});
  check(tb_measure_pkg::idle_enabled == 0, $sformatf(
        "%s: a gated unit's clock enable was high in %0d cycles of the idle window, first %s",
        when,
        tb_measure_pkg::idle_enabled,
        tb_measure_pkg::idle_first
        ));
endtask

// noise-only job: NOISE bit-exact against the model, and the model's own conversion as information
task test_noise();
  int unsigned e0, e1, e2, e3;
  longint noise;
  real mean;
  tb_measure_pkg::clear_events();
  test_case();
  if (!jobs_measured()) return;
  check(case_jobs.size() == 1, $sformatf("the noise case queues %0d jobs, one expected",
                                         case_jobs.size()));
  expect_fine_step(case_jobs[0]);
  void'(tb_job_record(case_jobs[0], e0, e1, e2, e3));
  check(tb_measure_pkg::commits[0].word[3] == e3, $sformatf(
        "NOISE %0d, model %0d", tb_measure_pkg::commits[0].word[3], e3));
  mean = tb_measure_pkg::tb_job_fine_mean(case_jobs[0], noise);
  check(mean >= 0.0, "the model gives no fine sums for the noise-only job");
  check(noise == longint'(e3), $sformatf(
        "the model's noise figure %0d differs from its record's NOISE %0d", noise, e3));
  $display("tb: measure noise on %s: NOISE %0d, model %0d", build,
           tb_measure_pkg::commits[0].word[3], e3);
  if (mean > 0.0 && noise > 0)
    $display("tb: measure noise on %s: model mean of the fine sums of every candidate %.1f, fine noise to NOISE %.2f dB (information)",
             build, mean, 10.0 * $log10(mean / real'(noise)));
endtask

task run_measure_test(string name);
  case (name)
    "latency": test_latency();
    "throughput": test_throughput();
    "power_idle": test_power_idle();
    "power_job": test_power_job();
    "noise": test_noise();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
