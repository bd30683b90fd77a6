; Switching error of three shares.
; For shares x0, x1, x2 below q with x0 + x1 + x2 = x + t q and x below q, the switched
; shares y_i = floor(x_i 2^14 / q) sum to F(x) + t 2^14 - e with e in {0, 1, 2}.
(set-logic QF_LIA)
(set-option :print-success false)

(define-fun switched ((x Int) (y Int)) Bool
  (and (<= 0 x) (< x 3329) (<= (* 3329 y) (* 16384 x)) (< (* 16384 x) (+ (* 3329 y) 3329))))

(declare-fun x0 () Int)
(declare-fun x1 () Int)
(declare-fun x2 () Int)
(declare-fun y0 () Int)
(declare-fun y1 () Int)
(declare-fun y2 () Int)
(declare-fun x () Int)
(declare-fun fx () Int)
(declare-fun t () Int)

(assert (switched x0 y0))
(assert (switched x1 y1))
(assert (switched x2 y2))
(assert (= (+ x0 x1 x2) (+ x (* 3329 t))))
(assert (switched x fx))

(define-fun error () Int (- (+ fx (* 16384 t)) (+ y0 y1 y2)))
(assert (not (and (<= 0 error) (<= error 2))))
(check-sat)
