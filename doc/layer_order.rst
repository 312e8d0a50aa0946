Layer order
===========

The decoder core processes the rows of a base graph in the layer order
below, which is held in the schedule table of the core
(``rtl/core/nrv_sched_rom.v``). The layer order changes the decoded result,
so a model that you compare with the core must use the same order. Each
line of a layer table holds ten consecutive layers, and its first column
gives the step of the first of them. Inside a layer, the core reads the
columns in the read order listed after it. Among equal magnitudes, the
edge read first holds min1, which decides the message of that edge under
the min1 correction, so a model must break ties in the same order. The
write order changes only the timing and is not listed. The tables, the
model's copy of both orders and this page are written by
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

Read order of the columns of each row of BG1:

=====  =================================================
Row    Columns in read order
=====  =================================================
0      2 3 15 11 16 20 5 12 19 18 10 1 23 0 21 22 9 6 13
1      4 24 7 14 17 0 8 3 5 2 9 11 12 15 16 19 21 22 23
2      25 1 10 6 13 18 20 0 2 5 4 7 8 9 14 15 17 19 24
3      11 3 21 16 12 22 0 1 4 6 7 8 10 13 14 17 18 20 25
4      26 1 0
5      27 16 21 3 12 22 0 1
6      6 18 10 11 17 13 20 28 0
7      7 4 8 1 14 29 0
8      12 3 24 19 21 16 30 22 0 1
9      17 20 18 13 31 11 0 1 10
10     8 7 4 14 2 32 1
11     22 21 33 23 16 0 12 1
12     11 34 10 13 18 1 0
13     3 7 20 23 35 0
14     21 12 17 15 36 16 0
15     13 1 37 10 25 18 0
16     11 38 20 22 1 3
17     16 21 14 39 0 17
18     1 18 12 40 13 19
19     7 41 8 10 0 1
20     42 3 22 11 9 0
21     20 43 21 16 5 1
22     13 17 0 12 44
23     45 18 1 10 2
24     46 3 22 0 11 4
25     14 47 6 7 1
26     4 15 48 2 0
27     8 1 49 6
28     50 21 19 0 4
29     25 14 1 18 51
30     13 24 0 52 10
31     7 53 25 22 1
32     12 14 24 0 54
33     2 11 21 1 55
34     7 0 17 15 56
35     57 12 6 22 1
36     18 0 58 15 14
37     13 59 23 1
38     12 9 60 0 10
39     61 3 19 7 1
40     0 62 17 8
41     18 9 1 63 3
42     4 64 0 24
43     16 65 1 25 18
44     22 66 0 9 7
45     67 6 1 10
=====  =================================================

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

Read order of the columns of each row of BG2:

=====  =====================
Row    Columns in read order
=====  =====================
0      9 0 10 3 2 6 1 11
1      4 7 8 12 5 0 3 6 9 11
2      13 1 10 0 3 4 8 12
3      2 5 6 7 9 1 4 8 10 13
4      14 11 0 1
5      15 7 0 5 1 11
6      11 0 16 7 9 5
7      13 17 7 5 1 11
8      18 12 0 1
9      8 10 19 11 1
10     6 0 7 20 1
11     0 13 21 7 9
12     22 1 3 11
13     23 1 8 13 0
14     24 11 1 6 13
15     10 0 25 11
16     9 1 12 26 11
17     11 27 5 1 12
18     7 6 0 28
19     29 0 10 1
20     11 4 30 1
21     13 31 8 0
22     2 32 1
23     5 3 33 0
24     9 34 1 2
25     35 0 5
26     13 12 7 36 2
27     37 0 6
28     1 2 5 38
29     4 39 0
30     2 9 40 5 7
31     13 41 1
32     5 42 12 0
33     10 7 2 43
34     44 13 12 0
35     1 5 11 45
36     7 46 2 0
37     10 13 47
38     11 5 1 48
39     0 12 7 49
40     50 10 13 2
41     1 11 5 51
=====  =====================
