Layer order
===========

The decoder core processes the rows of a base graph in the layer order
below, which is held in the schedule table of the core
(``rtl/core/nrv_sched_rom.v``). The layer order changes the decoded result,
so a model that you compare with the core must use the same order. The read
and write order of the columns inside each layer change only the timing and
are not listed. Each line of a table holds ten consecutive layers, and its
first column gives the step of the first of them. The table, the model's
copy of the order and this page are written by
``python3 scripts/gen_schedule.py``. BG2 processes its four core rows
last, because it converges faster that way within a fixed number of
iterations. BG1 keeps them first.

Base graph 1
------------

The schedule takes 336 cycles per iteration at Zc 384 for 316 edges.

========  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
Step      +0    +1    +2    +3    +4    +5    +6    +7    +8    +9  
========  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
0         0     1     2     3     4     5     6     7     8     9   
10        10    11    12    13    14    15    16    17    18    19  
20        20    21    22    23    24    25    26    27    28    29  
30        30    31    32    33    34    35    36    37    38    39  
40        40    41    42    43    44    45  
========  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====

Base graph 2
------------

The schedule takes 229 cycles per iteration at Zc 384 for 197 edges.

========  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
Step      +0    +1    +2    +3    +4    +5    +6    +7    +8    +9  
========  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
0         6     13    4     7     8     9     10    30    12    11  
10        14    15    16    5     31    19    20    21    22    23  
20        24    25    26    27    28    29    17    18    32    33  
30        34    35    36    37    38    39    40    41    0     1   
40        2     3   
========  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
