`include "nhn_assert.svh"

module nhn_sf_sweep
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          valid_i,
    input  sf_set_words_t words_i,
    input  agent_mask_t   remove_i,
    input  agent_mask_t   absent_i,
    output sf_set_words_t words_o
);

  sf_set_entries_t entries;
  sf_set_entries_t kept;

  for (genvar way = 0; way < SfWays; way++) begin : g_way
    assign entries[way] = words_i[way][EntryW-1:0];

    if (SfPairVector) begin : g_pointer
      localparam int unsigned PairW = 2 * PtrW;

      sharer_ptr_t             ptrs;
      sharer_ptr_t             left;
      logic                    drop0;
      logic                    drop1;
      logic        [PairW-1:0] pairs;
      logic        [PairW-1:0] pairs_left;

      assign ptrs  = entries[way].sharers;
      assign drop0 = remove_i[ptrs.ptr0];
      assign drop1 = remove_i[ptrs.ptr1];
      assign pairs = {ptrs.ptr1, ptrs.ptr0};

      // a pair bit goes only when neither agent of the pair is connected
      for (genvar pair = 0; pair < PairW; pair++) begin : g_pair
        if (pair < PairCount) begin : g_used
          assign pairs_left[pair] = pairs[pair] && !(absent_i[2*pair] && absent_i[2*pair+1]);
        end else begin : g_spare
          assign pairs_left[pair] = pairs[pair];
        end
      end

      always_comb begin
        kept[way] = entries[way];
        left = ptrs;
        if (entries[way].state == SF_I) begin
          left = ptrs;
        end else if (ptrs.vector) begin
          {left.ptr1, left.ptr0} = pairs_left;
          if (pairs_left == '0) begin
            kept[way].state = SF_I;
          end
        end else if (drop0 && drop1) begin
          kept[way].state = SF_I;
        end else if (drop0) begin
          // the owner slot empties, so the holder left behind is clean
          left.ptr0 = ptrs.ptr1;
          kept[way].state = SF_S;
        end else if (drop1) begin
          left.ptr1 = ptrs.ptr0;
        end
        kept[way].sharers = (kept[way].state == SF_I) ? '0 : left;
      end

      `NHN_ASSERT(a_sweep_pointer_removed,
                  !valid_i || (kept[way].state == SF_I) || ptrs.vector ||
                  (!remove_i[left.ptr0] && !remove_i[left.ptr1]))
    end else begin : g_exact
      logic unused_absent;
      assign unused_absent = ^absent_i;

      always_comb begin
        kept[way] = entries[way];
        kept[way].sharers = entries[way].sharers & ~remove_i;
        if ((entries[way].state != SF_I) && (kept[way].sharers == '0)) begin
          kept[way].state = SF_I;
        end
      end
    end
  end

  // replacement bits and tags stay as read
  always_comb begin
    for (int unsigned way = 0; way < SfWays; way++) begin
      words_o[way] = words_i[way];
      words_o[way][EntryW-1:0] = kept[way];
    end
  end

  // checks
  for (genvar way = 0; way < SfWays; way++) begin : g_check
    if (!SfPairVector) begin : g_exact_check
      `NHN_ASSERT(a_sweep_exact_removed, !valid_i || ((kept[way].sharers & remove_i) == '0))
    end
    `NHN_ASSERT(a_sweep_free_stays_free,
                !valid_i || (entries[way].state != SF_I) || (kept[way].state == SF_I))
    `NHN_ASSERT(a_sweep_tag_kept, !valid_i || (kept[way].tag == entries[way].tag))
  end

endmodule
