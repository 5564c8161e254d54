# Credit scheduler parts, checked together

# Read the run log of every part
FNR == 1 { logs++ }
/^PASS tb_credit_sched/ { passed++ }
/^tb_credit_sched: case CASE_/ { ran[$3]++ }
/^tb_credit_sched: [0-9]+ of [0-9]+ cases run$/ { cases = $4 }
/^tb_credit_sched: reached / { reached[$3] += $4 }

# Require every part but the known failures passed, every case run once
# and every case reached
END {
  bad = 0
  if (logs != parts || passed < parts - known) {
    printf "unit credit_sched: %d of %d part logs read, %d passed\n", logs, parts, passed
    bad = 1
  }
  if (cases == 0) {
    print "unit credit_sched: no case count"
    bad = 1
  }
  count = 0
  for (name in ran) {
    count++
    if (ran[name] != 1) {
      printf "unit credit_sched: %s ran %d times\n", name, ran[name]
      bad = 1
    }
  }
  if (count != cases) {
    printf "unit credit_sched: %d of %d cases ran\n", count, cases
    bad = 1
  }
  total = split("over decided class0 take return clear clear_issue clamp swap debt fair " \
                "held_quiet held_wait trickle held_crowded held_full refill took_cleared", names, " ")
  for (i = 1; i <= total; i++) {
    if (reached[names[i]] == 0) {
      printf "unit credit_sched: %s never reached\n", names[i]
      bad = 1
    } else {
      printf "unit credit_sched: %s reached %d times\n", names[i], reached[names[i]]
    }
  }
  exit bad
}
