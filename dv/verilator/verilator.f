--timing
--assert
--coverage-line
--coverage-user
--x-assign unique
--x-initial unique
--timescale 1ns/1ps
-Wno-fatal
-Wno-lint
-Wno-style
-Wno-TIMESCALEMOD
--unroll-count 4
