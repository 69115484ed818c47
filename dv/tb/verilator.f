+define+BF_TB_CARD_BLOCK
dv/tb/bf_tb_card.cpp
-f dv/tb/tb.f
