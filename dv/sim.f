--binary
--timing
--assert
--x-assign unique
--x-initial unique
-Wno-fatal
-Irtl/include
-Idv/tb
-Idv/sva
-CFLAGS -O1
