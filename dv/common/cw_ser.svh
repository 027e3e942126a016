// Serializer model: ready pattern, word capture, valid-after-first-word rule

typedef class cw_ds_parser;

class cw_ser_model;
  virtual cw_ser_if vif;
  bit bursty;
  int unsigned credit;
  int unsigned gap;
  bit started;
  longint unsigned cycle;
  longint unsigned t0_cycle;
  longint unsigned words;
  int unsigned underruns;
  // set by a test around an rst_n that it drives itself, so that the cycle
  // in which valid falls with the reset is not counted as an underrun
  bit in_reset;
  cw_ds_parser listeners[$];

  function new(virtual cw_ser_if ser_vif);
    vif = ser_vif;
  endfunction

  function void reset();
    started = 0;
    words = 0;
    credit = 0;
    gap = 0;
  endfunction

  // 625 words in every 720 cycles. The bursty pattern waits up to 64 cycles
  // and then spends the credit it saved, so the average is the same.
  function bit next_ready();
    credit += 625;
    if (!bursty) begin
      if (credit >= 720) begin
        credit -= 720;
        return 1;
      end
      return 0;
    end
    if (gap > 0) begin
      gap--;
      return 0;
    end
    if (credit >= 720) begin
      credit -= 720;
      return 1;
    end
    gap = $urandom_range(64, 1) - 1;
    return 0;
  endfunction

  task run();
    vif.ready <= 0;
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (vif.ready === 1'b1) begin
        if (vif.valid === 1'b1) begin
          if (!started) t0_cycle = cycle;
          started = 1;
          words++;
          foreach (listeners[i]) listeners[i].put_word(vif.data, cycle);
        end else if (started && !in_reset) begin
          underruns++;
          if (underruns <= 5) $error("serializer: ready high without valid after the first word");
        end
      end
      vif.ready <= next_ready();
    end
  endtask
endclass
