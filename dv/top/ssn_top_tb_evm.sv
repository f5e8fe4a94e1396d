// EVM monitor bound into ssn_top: equalized data carriers against the sent symbols
module ssn_top_tb_evm
  import ssn_pkg::*;
  import ssn_top_tb_pkg::*;
(
    input logic       clk_i,
    input logic       eq_demap_valid,
    input logic       eq_demap_ready,
    input ssn_eqout_t eq_demap_beat,
    input logic [SEQ_N-1:0] ctl_kill
);

  // Reference symbols are scaled by 2^20 in the model's file, outputs are Q3.12
  localparam real REF_SCALE = 1048576.0;
  localparam real OUT_SCALE = 4096.0;

  typedef struct {
    int  model_seq;
    int  carriers;
    real error;
    real power;
    int  order_errors;
    bit  killed;
  } evm_sum_t;

  int       ref_re[int][$];
  int       ref_im[int][$];
  int       model_evm[int];
  int       tolerance[int];
  evm_sum_t sums[int];

  initial begin
    string dir;
    string path;
    string line;
    int fd;
    int seq;
    seq = -1;
    if (!$value$plusargs("data=%s", dir)) dir = ".";
    path = {dir, "/evm.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    else begin
      while ($fgets(line, fd)) begin
        int count, evm, tol, re, im;
        string key;
        if ($sscanf(line, "burst %d %d %d %d", seq, count, evm, tol) == 4) begin
          model_evm[seq] = evm;
          tolerance[seq] = tol;
          if (tol >= 0) evm_expected++;
        end else if ($sscanf(line, "%d %d", re, im) == 2 && seq >= 0) begin
          ref_re[seq].push_back(re);
          ref_im[seq].push_back(im);
        end
      end
      $fclose(fd);
    end
  end

  function automatic void header(int seq);
    evm_sum_t s;
    s.model_seq = timing_by_seq.exists(seq) ? timing_by_seq[seq].model_seq : -1;
    s.carriers = 0;
    s.error = 0.0;
    s.power = 0.0;
    s.order_errors = 0;
    s.killed = 1'b0;
    sums[seq] = s;
  endfunction

  function automatic void carrier(int seq, int sym, ssn_iq_t x);
    int m;
    int per_symbol;
    real re, im, dre, dim;
    if (!sums.exists(seq) || sums[seq].model_seq < 0) return;
    m = sums[seq].model_seq;
    if (!ref_re.exists(m)) return;
    per_symbol = ref_re[m].size() / timing_by_seq[seq].nsym;
    if (sums[seq].carriers >= ref_re[m].size()) begin
      sums[seq].order_errors++;
      return;
    end
    if (sums[seq].carriers / per_symbol != sym) sums[seq].order_errors++;
    re = real'(ref_re[m][sums[seq].carriers]) / REF_SCALE;
    im = real'(ref_im[m][sums[seq].carriers]) / REF_SCALE;
    dre = real'(x.i) / OUT_SCALE - re;
    dim = real'(x.q) / OUT_SCALE - im;
    sums[seq].error += dre * dre + dim * dim;
    sums[seq].power += re * re + im * im;
    sums[seq].carriers++;
  endfunction

  function automatic void trailer(int seq);
    evm_sum_t s;
    int m;
    real evm;
    real model;
    if (!sums.exists(seq) || sums[seq].model_seq < 0) return;
    s = sums[seq];
    m = s.model_seq;
    sums.delete(seq);
    if (!ref_re.exists(m)) return;

    // A killed burst drops the rest of its carriers, so it has nothing to compare
    if (s.killed) return;
    check(s.carriers == ref_re[m].size() && s.order_errors == 0,
          $sformatf("burst %0d: %0d equalized carriers, expected %0d, %0d out of order", m,
                    s.carriers, ref_re[m].size(), s.order_errors));
    if (s.carriers == 0 || s.power <= 0.0) return;
    evm = 10.0 * $log10(s.error / s.power + 1.0e-12);
    model = real'(model_evm[m]) / 100.0;
    $display("[%0t] evm burst %0d: block %0.2f dB, floating-point model %0.2f dB, difference %0.2f dB over %0d carriers",
             $time, m, evm, model, evm - model, s.carriers);
    if (tolerance[m] >= 0) begin
      evm_measured++;
      check(evm - model <= real'(tolerance[m]) / 100.0 && model - evm <= real'(tolerance[m]) / 100.0,
            $sformatf("burst %0d: EVM %0.2f dB, model %0.2f dB, allowed difference %0.2f dB", m, evm,
                      model, real'(tolerance[m]) / 100.0));
    end
  endfunction

  // Kill bits stay set until the trailer reaches the controller, so a burst
  // killed before its trailer leaves the equalizer is seen here
  always @(posedge clk_i) begin
    foreach (sums[seq]) if (ctl_kill[seq]) sums[seq].killed = 1'b1;
  end

  always @(posedge clk_i) begin
    if (eq_demap_valid && eq_demap_ready) begin
      int seq;
      seq = int'(eq_demap_beat.burst.seq);
      case (eq_demap_beat.kind)
        BEAT_HDR: header(seq);
        BEAT_DATA: begin
          if (eq_demap_beat.count >= 2'd1)
            carrier(seq, int'(eq_demap_beat.sym), eq_demap_beat.lane[0].x);
          if (eq_demap_beat.count >= 2'd2)
            carrier(seq, int'(eq_demap_beat.sym), eq_demap_beat.lane[1].x);
        end
        BEAT_TRL: trailer(seq);
        default: ;
      endcase
    end
  end

endmodule
