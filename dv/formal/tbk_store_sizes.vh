// Walked-run store and dispatch window cut down for the progress proof.

localparam integer HSL_TBK_STORE_ITEMS = 1;
localparam integer HSL_TBK_STORE_SLOT_W = 1;
localparam integer HSL_TBK_STORE_PAGES = 2;
localparam integer HSL_TBK_STORE_PAGE_SEL_W = 1;
localparam integer HSL_TBK_STORE_PAGE_WORDS = 2;
localparam integer HSL_TBK_STORE_OFFSET_W = 1;
localparam integer HSL_TBK_STORE_COUNT_W = 8;
localparam integer HSL_TBK_WINDOW = 4;
localparam integer HSL_TBK_WINDOW_W = 2;
