// CMOs at the home node and the link events that bound the sequencer's answers

// A CMO reaches the copies of the other caches before its CmoAck
function automatic void cmo_snoops(home_txn txn);
  for (int d = 0; d < NUM_CACHES; d++) begin
    if (d == txn.cache) continue;
    if (txn.op == REQ_CLEAN_SHARED && refm.dir_get(txn.line, d) == DIR_E)
      send_snoop(txn, d, SNP_SHARED);
    if (txn.op != REQ_CLEAN_SHARED && refm.dir_get(txn.line, d) != DIR_I)
      send_snoop(txn, d, SNP_UNIQUE);
  end
endfunction

// No CMO changes a value in memory. When its CmoAck is built, every store
// performed before it is at the home node, and the issuer of CLEAN_INV or
// MAKE_INV has given up its copy.
function automatic void cmo_response(home_txn txn);
  int c;
  c = txn.cache;
  txn.rsp_op = RSP_CMO_ACK;
  for (int w = 0; w < WORDS_PER_LINE; w++) begin
    longint   word;
    version_t ver;
    word = txn.line * WORDS_PER_LINE + w;
    ver  = refm.current(word);
    checks++;
    if ((ver.poison != refm.home_poisoned(word) || (!ver.poison && ver.value != refm.home_value(
            word
        ))) && !refm.store_inflight_to(word, cycle + 1))
      tb_error($sformatf(
               "home: %s from cache %0d for line %h finds word %0d %h at the home node, the last store wrote %h",
               txn.op.name(),
               c,
               txn.line,
               w,
               refm.home_value(
                   word
               ),
               ver.value
               ));
  end
  if (txn.op != REQ_CLEAN_SHARED && refm.dir_get(txn.line, c) != DIR_I) begin
    rel_checks.push_back('{c, txn.line, refm.grant_time(txn.line, c), cycle + 1, txn.op.name()});
    refm.dir_set(txn.line, c, DIR_I);
    refm.set_clean(txn.line, c);
  end
  if (cmo_err_line.exists(txn.line)) begin
    cmo_err_line.delete(txn.line);
    txn.error = 1'b1;
    if (amo_ref != null) amo_ref.cmo_failed[txn.line*MAX_CACHES+c] = 1'b1;
  end
endfunction

function automatic void note_response(int c, home_txn txn, int beat);
  if (txn.rsp_op == RSP_DATA && (beat == 1 || txn.error)) fill_done_at[c][txn.line] = cycle;
  if (txn.rsp_op == RSP_CMO_ACK) cmo_ack_at[c][txn.line] = cycle;
endfunction

// A clean line may still answer a snoop with data: the WRITE_CLEAN of a
// CBO.CLEAN answers from the write-back buffer, and an LR that met its fill may
// have installed the line in M
function automatic bit data_allowed(int c, longint line);
  return amo_ref != null && (amo_ref.clean_outstanding(c, line) || amo_ref.state_open(c, line));
endfunction

function automatic void note_snoop(snoop_out s);
  for (int w = 0; w < WORDS_PER_LINE; w++)
  snoop_data[s.cache][s.line*WORDS_PER_LINE+w] = s.has_data ? s.data[w] : 'x;
endfunction

