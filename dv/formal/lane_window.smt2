; Anchored window on the switched scale.
; For integer bounds 1 <= lo <= hi < lo + q with hi < 2q, A = F(lo) - 2 and
; W = F(hi) - F(lo) + 3, a value x below q with any error e in {0, 1, 2} satisfies
; (F(x) - e - A) mod 2^14 < W exactly when x or x + q lies in [lo, hi].
; F(v) = floor(v 2^14 / q) is taken on [0, 2q).
(set-logic QF_LIA)
(set-option :print-success false)

(define-fun scaled ((v Int) (f Int)) Bool
  (and (<= (* 3329 f) (* 16384 v)) (< (* 16384 v) (+ (* 3329 f) 3329))))

(declare-fun x () Int)
(declare-fun e () Int)
(declare-fun lo () Int)
(declare-fun hi () Int)
(declare-fun fx () Int)
(declare-fun flo () Int)
(declare-fun fhi () Int)
(declare-fun offset () Int)
(declare-fun wraps () Int)

(assert (and (<= 0 x) (< x 3329)))
(assert (and (<= 0 e) (<= e 2)))
(assert (and (<= 1 lo) (<= lo hi) (< hi (+ lo 3329)) (< hi 6658)))
(assert (scaled x fx))
(assert (scaled lo flo))
(assert (scaled hi fhi))

; offset = (F(x) - e - A) mod 2^14
(assert (= offset (+ (- fx e (- flo 2)) (* 16384 wraps))))
(assert (and (<= 0 offset) (< offset 16384)))

(define-fun accepted () Bool (< offset (+ (- fhi flo) 3)))
(define-fun inside () Bool
  (or (and (<= lo x) (<= x hi)) (and (<= lo (+ x 3329)) (<= (+ x 3329) hi))))
(assert (not (= accepted inside)))
(check-sat)
