# Deliberate test bug: a woken retry waiter's flag is not cleared at its S2 outcome, so the grant-ack table keeps an entry for a replay that has left.
# file: rtl/mshr/pyl2_mshr_file.sv
# run: unit mshr min
# expect: kept_count_matches_woken
405s/retry_woken_q\[i\] <= 1'b0;/retry_woken_q[i] <= retry_woken_q[i];/
