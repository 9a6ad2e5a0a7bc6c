// Pass times seen at the AXI port

class rtm_pass_log;
  typedef struct {
    longint cycle;
    int     beats;
  } request_t;

  virtual rtm_axi_if axi;

  // Requests from the first cycle of their VALID, and accepted responses, of the running job
  request_t  reads[$];
  request_t  writes[$];
  longint    read_beats[$];
  longint    responses[$];
  longint    start = 0;
  bit        active = 0;
  int        strays = 0;

  // Context whose passes are logged. Bursts in the image area of its job
  // belong to SPILL and RESTORE and are counted apart.
  int        ctx = 0;
  bit [31:0] image_base[$];
  longint    image_bytes[$];
  longint    copy_read_beats = 0;
  longint    copy_write_beats = 0;

  // Bursts open per ID, each marked when it is logged, so that stray
  // responses and other traffic stay out of the log
  bit        reads_open[32][$];
  bit        writes_open[32][$];
  longint    ar_since = -1;
  longint    aw_since = -1;

  function new(virtual rtm_axi_if bus, int context_index = 0);
    axi = bus;
    ctx = context_index;
  endfunction

  function bit in_image(bit [31:0] addr);
    foreach (image_base[i])
      if (addr >= image_base[i] && longint'(addr) < longint'(image_base[i]) + image_bytes[i])
        return 1;
    return 0;
  endfunction

  function void clear();
    reads.delete();
    writes.delete();
    read_beats.delete();
    responses.delete();
    strays = 0;
    copy_read_beats = 0;
    copy_write_beats = 0;
  endfunction

  // Forget every burst, as a reset of the block and the memory does
  function void on_reset();
    clear();
    active = 0;
    foreach (reads_open[i]) reads_open[i].delete();
    foreach (writes_open[i]) writes_open[i].delete();
    image_base.delete();
    image_bytes.delete();
    ar_since = -1;
    aw_since = -1;
  endfunction

  function void begin_job(longint now);
    clear();
    start = now;
    active = 1;
  endfunction

  // Sample the port at one clock edge
  function void sample(longint now);
    longint cycle = now - start;

    // Responses first, so that a response in the cycle of its own request is a stray
    if (axi.rvalid === 1'b1 && axi.rready === 1'b1) begin
      if (reads_open[axi.rid].size() > 0) begin
        if (active && reads_open[axi.rid][0]) read_beats.push_back(cycle);
        if (axi.rlast === 1'b1) void'(reads_open[axi.rid].pop_front());
      end else begin
        strays++;
      end
    end
    if (axi.bvalid === 1'b1 && axi.bready === 1'b1) begin
      if (writes_open[axi.bid].size() > 0) begin
        if (active && writes_open[axi.bid][0]) responses.push_back(cycle);
        void'(writes_open[axi.bid].pop_front());
      end else begin
        strays++;
      end
    end

    // Requests, timed from the first cycle of VALID
    if (axi.arvalid === 1'b1) begin
      if (ar_since < 0) ar_since = cycle;
      if (axi.arready === 1'b1) begin
        bit mine = int'(axi.arid[RTM_AXI_ID_CTX_BIT]) == ctx;
        bit copy = mine && in_image(axi.araddr);
        if (active && mine && !copy) reads.push_back('{ar_since, int'(axi.arlen) + 1});
        if (active && copy) copy_read_beats += int'(axi.arlen) + 1;
        reads_open[axi.arid].push_back(mine && !copy);
        ar_since = -1;
      end
    end else begin
      ar_since = -1;
    end
    if (axi.awvalid === 1'b1) begin
      if (aw_since < 0) aw_since = cycle;
      if (axi.awready === 1'b1) begin
        bit mine = int'(axi.awid[RTM_AXI_ID_CTX_BIT]) == ctx;
        bit copy = mine && in_image(axi.awaddr);
        if (active && mine && !copy) writes.push_back('{aw_since, int'(axi.awlen) + 1});
        if (active && copy) copy_write_beats += int'(axi.awlen) + 1;
        writes_open[axi.awid].push_back(mine && !copy);
        aw_since = -1;
      end
    end else begin
      aw_since = -1;
    end
  endfunction

  function longint total_read_beats();
    longint total = 0;
    foreach (reads[i]) total += reads[i].beats;
    return total;
  endfunction

  function longint total_write_beats();
    longint total = 0;
    foreach (writes[i]) total += writes[i].beats;
    return total;
  endfunction

  // Give each pass its requests and responses, in order, by the AXI beats the
  // model gives it. Passes never overlap, so every stream splits by counts. A
  // pass whose traffic stays in the scratchpad gets nothing.
  function string split(ref rtm_pass_t passes[$]);
    int next_read = 0, next_write = 0, next_beat = 0, next_response = 0;
    string problem = "";
    foreach (passes[i]) begin
      longint beats = 0;
      int bursts = 0;
      passes[i].first_request = -1;
      passes[i].last_read = -1;
      passes[i].last_response = -1;

      // Read bursts and their beats
      while (beats < passes[i].rd_beats && next_read < reads.size()) begin
        if (passes[i].first_request < 0) passes[i].first_request = reads[next_read].cycle;
        beats += reads[next_read].beats;
        next_read++;
      end
      if (beats != passes[i].rd_beats && problem == "")
        problem = $sformatf("pass %0d (%s%0d) read %0d beats, the model %0d", i,
                            rtm_plan::kind_name(passes[i].kind), passes[i].level, beats,
                            passes[i].rd_beats);
      next_beat += int'(beats);
      if (beats > 0 && next_beat <= read_beats.size())
        passes[i].last_read = read_beats[next_beat-1];

      // Write bursts and their responses
      beats = 0;
      while (beats < passes[i].wr_beats && next_write < writes.size()) begin
        if (passes[i].first_request < 0 || writes[next_write].cycle < passes[i].first_request)
          passes[i].first_request = writes[next_write].cycle;
        beats += writes[next_write].beats;
        bursts++;
        next_write++;
      end
      if (beats != passes[i].wr_beats && problem == "")
        problem = $sformatf("pass %0d (%s%0d) wrote %0d beats, the model %0d", i,
                            rtm_plan::kind_name(passes[i].kind), passes[i].level, beats,
                            passes[i].wr_beats);
      next_response += bursts;
      if (bursts > 0 && next_response <= responses.size())
        passes[i].last_response = responses[next_response-1];
    end
    if (problem == "" && (next_read != reads.size() || next_write != writes.size()))
      problem = $sformatf("%0d read and %0d write bursts beyond the passes of the model",
                          reads.size() - next_read, writes.size() - next_write);
    if (problem == "" && (next_beat != read_beats.size() || next_response != responses.size()))
      problem = $sformatf("%0d R beats and %0d B responses seen, %0d and %0d expected",
                          read_beats.size(), responses.size(), next_beat, next_response);
    return problem;
  endfunction
endclass
