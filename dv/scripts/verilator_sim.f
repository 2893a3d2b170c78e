--binary
--timing
--assert
-Wno-fatal
-O2
--x-assign unique
--x-initial unique
-CFLAGS "-O1 -march=x86-64"
