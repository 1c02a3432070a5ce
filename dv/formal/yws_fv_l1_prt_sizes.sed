s/^\(  localparam int PRT_ENTRIES = \)32;$/\14;/
s/^\(  localparam int ENTRY_W = \)5;$/\12;/
s/^\(  localparam int WAITERS = \)64;$/\18;/
s/^\(  localparam int WAITER_W = \)6;$/\13;/
