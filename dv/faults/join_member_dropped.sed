# Deliberate test bug: a join is not recorded in the primary's member set, so no fill entry owes the joined MSHR its grant.
# file: rtl/mshr/pyl2_mshr_file.sv
# run: top min merge_two
# expect: joined_mshr_owed_one_grant
550s/join_members_q\[i\]\[outcome_i.mshr\] <= 1'b1;/join_members_q[i][outcome_i.mshr] <= 1'b0;/
