// WR-2: a reset of a wrapper alone in each handshake state, and an acknowledge dropped in
// mid-segment, each followed by a user read in the first cycle after it

function automatic longint wrap_reset_end(int wrapper);
  case (wrapper)
    0: return wrap_bus.user0.last_reset_end;
    1: return wrap_bus.user1.last_reset_end;
    2: return wrap_bus.user2.last_reset_end;
    default: return wrap_bus.user3.last_reset_end;
  endcase
endfunction

function automatic longint wrap_first_read_after_reset(int wrapper);
  case (wrapper)
    0: return wrap_bus.user0.first_read_after_reset;
    1: return wrap_bus.user1.first_read_after_reset;
    2: return wrap_bus.user2.first_read_after_reset;
    default: return wrap_bus.user3.first_read_after_reset;
  endcase
endfunction

function automatic bit wrap_user_owned(int wrapper);
  case (wrapper)
    0: return wrap_bus.owned0 === 1'b1;
    1: return wrap_bus.owned1 === 1'b1;
    2: return wrap_bus.owned2 === 1'b1;
    default: return wrap_bus.owned3 === 1'b1;
  endcase
endfunction

function automatic bit wrap_user_request(int wrapper);
  case (wrapper)
    0: return wrap_bus.test_req0 === 1'b1;
    1: return wrap_bus.test_req1 === 1'b1;
    2: return wrap_bus.test_req2 === 1'b1;
    default: return wrap_bus.test_req3 === 1'b1;
  endcase
endfunction

function automatic bit wrap_user_lost(int wrapper);
  case (wrapper)
    0: return wrap_bus.lost0 === 1'b1;
    1: return wrap_bus.lost1 === 1'b1;
    2: return wrap_bus.lost2 === 1'b1;
    default: return wrap_bus.lost3 === 1'b1;
  endcase
endfunction

// a reset of the wrapper alone now, a read in the first cycle after it, and contents-lost seen
task automatic wrap_reset_case(input int wrapper, input string state);
  longint lost_before = wrap_user_stat(wrapper, UserLost);
  longint reset_end;
  @(negedge clk);
  wrap_reset_alone(wrapper, 3);
  wrap_read_word(wrapper, $urandom_range(WrapWordsOf[wrapper] - 1));
  wait_cycles(12);
  reset_end = wrap_reset_end(wrapper);
  if (wrap_first_read_after_reset(wrapper) != reset_end) begin
    tb_error($sformatf(
             "wrapper %0d reset when %s: first read after the reset in %0d, the reset ended in %0d",
             wrapper,
             state,
             wrap_first_read_after_reset(
                 wrapper
             ),
             reset_end
             ));
  end
  if (wrap_user_stat(wrapper, UserLost) <= lost_before) begin
    tb_error($sformatf("wrapper %0d reset when %s: contents-lost not set", wrapper, state));
  end
  $display("wrap_reset: wrapper %0d reset when %s, reset ended in %0d, first read in %0d", wrapper,
           state, reset_end, wrap_first_read_after_reset(wrapper));
endtask

task automatic test_wrap_reset();
  longint rises;
  longint falls;
  longint releases;
  longint protocol_before;
  wrap_begin();
  wrap_short_tte();
  wr(hdr("PCS_WRAP_GRANT_TIMEOUT_OFFSET"), 400);
  wrap_fill_all(4'b1000);
  wrap_grant_delay(3, 60, 80);

  // idle
  wrap_reset_case(3, "idle");

  // requesting: the request reaches the user, which waits before acknowledging
  wrap_mode(3, WrapModeTransparent);
  wrap_commit();
  while (!wrap_user_request(
      3
  )) begin
    @(posedge clk);
  end
  wait_cycles(5);
  falls = wrap_bus.own_falls[3];
  wrap_reset_case(3, "requesting");
  while (wrap_bus.own_falls[3] == falls) begin
    @(posedge clk);
  end
  if (pcs_wrap_value(3, WrapGrantTimeouts) == 0) begin
    tb_error("wrapper 3 reset when requesting: the block did not withdraw at the grant timeout");
  end

  // granted, in mid-segment: the block sees the acknowledge fall early
  while (!wrap_user_owned(
      3
  )) begin
    @(posedge clk);
  end
  wait_cycles(150);
  wrap_clear_alarms();
  protocol_before = pcs_wrap_value(3, WrapProtocolMin);
  wrap_reset_case(3, "granted");
  wrap_expect_error(3, pcs_wrap_pkg_reason("ACK_EARLY"), "wrapper 3 reset when granted",
                    protocol_before);

  // releasing: the reset meets the release on its way to the wrapper
  releases = pcs_wrap_value(3, WrapSegments);
  while (pcs_wrap_value(
      3, WrapSegments
  ) == releases) begin
    @(posedge clk);
    if (wrap_bus.mtb_valid === 1'b1 && wrap_bus.mtb_id == 3 && wrap_bus.mtb_op == 2'd3) begin
      break;
    end
  end
  wrap_reset_case(3, "releasing");

  // drain: the request has just fallen
  falls = wrap_bus.own_falls[3];
  while (wrap_bus.own_falls[3] == falls) begin
    @(posedge clk);
  end
  wrap_reset_case(3, "drain");

  // an acknowledge dropped by the user in mid-segment
  wrap_clear_alarms();
  protocol_before = pcs_wrap_value(3, WrapProtocolMin);
  wrap_drop(3, 120, 100);
  wrap_expect_error(3, pcs_wrap_pkg_reason("ACK_EARLY"), "wrapper 3 acknowledge dropped",
                    protocol_before);
  wrap_read_word(3, 0);
  wrap_drop(3, 0, 0);
  wait_cycles(200);

  // segments go on after all of it
  wrap_wait_done(3, int'(pcs_wrap_value(3, WrapSegments)) + 2, 50_000);
  wrap_all_off();
  wrap_wait_idle();
  wrap_end("wrap_reset");
endtask
