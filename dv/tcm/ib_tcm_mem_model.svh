// ib_tcm_mem_model: contents of one TCM as the requester ports see them, written from the TCM
// contract: 64-bit words of two 32-bit halves, each half a Hsiao (39,32) code word. Per half it
// holds the data last written and the bits flipped in the stored code word since (error
// injection). Reads return corrected data (single flip) or the raw stored data (two flips);
// writes replace full halves and merge partial halves into the corrected old data, except that a
// partial half with two flips is left unchanged. Words whose state is uncertain (after a reset in
// the middle of traffic) are marked unknown until written again by the back door.
class ib_tcm_mem_model;

  // Outcome of one half of an access, for response and error-event checks.
  typedef struct {
    bit       was_read;  // the half was read (read, or partial half of a write)
    bit       known;     // its state was known
    int       errs;      // flips in the stored code word: 0, 1 or 2
    bit [6:0] syndrome;  // syndrome of the stored code word
    bit       dropped;   // partial write not done (uncorrectable old data)
  } half_result_t;

  int unsigned          words;  // 64-bit words in the TCM
  bit            [31:0] good[int unsigned];  // key {word, half}: data last written
  bit            [38:0] flips[int unsigned];  // key {word, half}: flipped code-word bits
  bit                   known[int unsigned];  // key {word, half}
  ib_hsiao_model        code;

  function new(int unsigned size_bytes, ib_hsiao_model hsiao);
    words = size_bytes / 8;
    code  = hsiao;
  endfunction

  static function int unsigned key(int unsigned word, int unsigned h);
    return (word << 1) | h;
  endfunction

  // Back-door write of a clean half (the harness writes the same code word into the RAM).
  function void set_half(int unsigned word, int unsigned h, bit [31:0] data);
    good[key(word, h)]  = data;
    flips[key(word, h)] = '0;
    known[key(word, h)] = 1'b1;
  endfunction

  function void set_unknown(int unsigned word);
    for (int unsigned h = 0; h < 2; h++) known[key(word, h)] = 1'b0;
  endfunction

  function bit is_known(int unsigned word, int unsigned h);
    return known.exists(key(word, h)) && known[key(word, h)];
  endfunction

  function int errs(int unsigned word, int unsigned h);
    return $countones(flips[key(word, h)]);
  endfunction

  function void inject(int unsigned word, int unsigned h, bit [38:0] mask);
    flips[key(word, h)] ^= mask;
  endfunction

  // Data a read returns for one half: corrected, or raw stored data when uncorrectable.
  function bit [31:0] read_data(int unsigned word, int unsigned h);
    int unsigned k;
    k = key(word, h);
    return ($countones(flips[k]) >= 2) ? (good[k] ^ flips[k][31:0]) : good[k];
  endfunction

  function half_result_t probe(int unsigned word, int unsigned h);
    half_result_t r;
    int unsigned  k;
    k          = key(word, h);
    r.was_read = 1'b1;
    r.known    = is_known(word, h);
    r.errs     = r.known ? $countones(flips[k]) : 0;
    r.syndrome = r.known ? code.syndrome(flips[k]) : '0;
    r.dropped  = 1'b0;
    return r;
  endfunction

  // A granted read: response data, flags and per-half results.
  function void read(int unsigned word, output bit [63:0] data, output bit [1:0] corr,
                     output bit [1:0] uncorr, output bit all_known, output half_result_t res[2]);
    all_known = 1'b1;
    for (int unsigned h = 0; h < 2; h++) begin
      res[h] = probe(word, h);
      all_known &= res[h].known;
      data[32*h+:32] = res[h].known ? read_data(word, h) : '0;
      corr[h]        = (res[h].errs == 1);
      uncorr[h]      = (res[h].errs >= 2);
    end
  endfunction

  // A granted write with byte enables be: per-half results (read only for partial halves).
  function void write(int unsigned word, bit [7:0] be, bit [63:0] wdata,
                      output half_result_t res[2]);
    for (int unsigned h = 0; h < 2; h++) begin
      bit          [3:0] hbe;
      int unsigned       k;
      k      = key(word, h);
      hbe    = be[4*h+:4];
      res[h] = '{was_read: 1'b0, known: 1'b1, errs: 0, syndrome: '0, dropped: 1'b0};
      if (hbe == 4'hf) begin
        set_half(word, h, wdata[32*h+:32]);
      end else if (hbe != 4'h0) begin
        res[h] = probe(word, h);
        if (!res[h].known) begin
          // Unknown old data: the merged half is unknown as well.
          known[k] = 1'b0;
        end else if (res[h].errs >= 2) begin
          res[h].dropped = 1'b1;
        end else begin
          bit [31:0] merged;
          for (int unsigned i = 0; i < 4; i++) begin
            merged[8*i+:8] = hbe[i] ? wdata[32*h+8*i+:8] : good[k][8*i+:8];
          end
          set_half(word, h, merged);
        end
      end
    end
  endfunction

endclass : ib_tcm_mem_model
