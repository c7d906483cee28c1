module bs_tb_out_sink
  import bs_pkg::*;
  import bs_ref_model_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              m_out_tvalid,
    output logic              m_out_tready,
    input  logic [BEAT_W-1:0] m_out_tdata,
    input  logic              m_out_tlast,
    input  logic [TAG_W-1:0]  m_out_tid,
    input  logic [0:0]        m_out_tuser
);

  // KNOBS
  bs_ref_model  model;
  int unsigned  ready_pct = 70;
  bit           hold = 1'b0;  // keeps m_out_tready low

  // STATE AND COUNTERS
  string        errors_q[$];
  bs_out_packet current;
  bs_out_packet captured[$];  // every complete packet since time 0
  int unsigned  packets = 0;
  int unsigned  aborted = 0;
  longint       cycle = 0;
  longint       last_packet_cycle = 0;
  bit           was_waiting = 1'b0;
  logic [BEAT_W+TAG_W+1:0] waiting_beat;

  function automatic void fail(string text);
    errors_q.push_back($sformatf("sink: %s", text));
  endfunction

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    process::self().srandom(seed ^ 32'h0C0F_FEE5);
    current = null;
    m_out_tready = 1'b0;

    forever begin
      @(posedge clk);
      cycle++;

      if (rst_n !== 1'b1) begin
        if (current != null) aborted++;
        current = null;
        was_waiting = 1'b0;
      end else begin
        // AXI4-Stream holds a beat until it is taken
        if (was_waiting) begin
          if (m_out_tvalid !== 1'b1) fail("m_out_tvalid dropped before the beat was taken");
          else if ({m_out_tdata, m_out_tid, m_out_tlast, m_out_tuser} !== waiting_beat)
            fail("output beat changed before it was taken");
        end
        if (m_out_tvalid === 1'b1 && $isunknown({m_out_tdata, m_out_tid, m_out_tlast, m_out_tuser}))
          fail("output beat carries unknown bits");

        was_waiting = m_out_tvalid === 1'b1 && !m_out_tready;
        waiting_beat = {m_out_tdata, m_out_tid, m_out_tlast, m_out_tuser};

        if (m_out_tvalid === 1'b1 && m_out_tready) begin
          if (current == null) begin
            current = new();
            current.tid = m_out_tid;
          end else if (m_out_tid != current.tid) begin
            fail($sformatf(
                 "m_out_tid changed from 0x%02h to 0x%02h inside a packet", current.tid, m_out_tid
                 ));
          end
          current.data.push_back(m_out_tdata);
          current.user.push_back(m_out_tuser[0]);
          current.last.push_back(m_out_tlast);
          if (m_out_tlast || current.data.size() > OUT_BEATS) begin
            if (!m_out_tlast)
              fail($sformatf("packet of tag 0x%02h runs past %0d beats", current.tid, OUT_BEATS));
            current.end_cycle = cycle;
            captured.push_back(current);
            packets++;
            last_packet_cycle = cycle;
            if (model != null) model.observe_packet(current);
            current = null;
          end
        end
      end

      m_out_tready <= !hold && ($urandom_range(99) < ready_pct);
    end
  end

endmodule
